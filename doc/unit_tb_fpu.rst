FPU unit testbench
==================

This page describes the unit testbench of the floating-point unit ``od_fpu``
(``dv/unit/fpu``): what it stimulates, what it checks and what it does not. It is written from
the floating-point unit page (port list, request encoding, stage occupancy rules, latencies,
CSR behaviour, arithmetic rules, the divide and square root protocol), the types and latency
constants of ``od_fpu_pkg`` and the RISC-V unprivileged specification, chapter "F" Standard
Extension for Single-Precision Floating-Point (version 2.2, with the IEEE 754-2019
minimumNumber and maximumNumber semantics of FMIN and FMAX). The expected values come from an
independent implementation, the host's IEEE 754 arithmetic; nothing is taken from the RTL.

Running
-------

``dv/unit/fpu/run.sh`` builds the testbench from a clean checkout with Verilator
(``--binary --timing --assert``, ``--x-assign unique --x-initial unique``) from
``rtl/pkg/pkg.f``, ``rtl/common/common.f`` and ``rtl/fpu/fpu.f``, all paths relative to the
repository root, together with the C++ reference ``od_fpu_ref.cc`` (DPI-C), compiled with
``-O2 -frounding-math -fno-fast-math``. Verilator warnings are fatal, so that an
elaboration-time ``$error`` of a parameter check stops the build. Build output goes to
``$OD_UNIT_BUILD/fpu`` (default ``build/unittb/fpu``). The script runs every test the binary
lists (``+list``), as many at once as there are processors, each with
``+verilator+rand+reset+2`` (random initial value of every register) and a fixed
``+verilator+seed``, prints one ``PASS``/``FAIL`` line per test in list order with the command
that reruns a failing one, and ends with the line ``N passed, N failed``; it exits nonzero on
any failure, a build that fails included.

Reference arithmetic
--------------------

``od_fpu_ref.cc`` computes the result and the flags ``{NV, DZ, OF, UF, NX}`` of one operation.

* Special operands are handled by the rules of the page, written out: canonical NaN
  ``0x7FC0_0000`` for every NaN result of FADD to FSQRT and FMIN/FMAX of two NaNs; NV for a
  signaling NaN operand, ``inf - inf``, ``0 * inf`` (also in the FMADD family with a quiet NaN
  addend), ``0/0``, ``inf/inf``, the square root of a negative value other than -0; DZ for a
  finite nonzero value over zero; exact infinities and zeros without flags.
* Finite operations use the host (x86-64 SSE): binary32 ``+``, ``*``, ``/``, ``std::sqrt``,
  ``std::fma`` and the integer-to-float conversions, under ``fesetround()`` for RNE, RTZ, RDN
  and RUP, with the flags from ``fetestexcept()``. Operands are read through volatile copies
  after the mode is set and the result is stored through a volatile before the flags are read;
  together with ``-frounding-math`` this keeps the compiler from folding or moving the
  operation across the mode change.
* RMM is not a host mode. It differs from RNE only when the exact result lies exactly halfway
  between two neighbours. The reference computes the RNE result; when it is inexact it also
  computes the RTZ result ``t`` and the midpoint ``m`` between ``t`` and its neighbour away from
  zero (``2^128`` above the largest finite value) in binary64, where it is exact, and tests
  "exact result = ``m``" exactly: a sum with Knuth's TwoSum (``s + e`` equals the exact sum of two
  binary64 values), a product directly (48 bits), FMA as the exact binary64 product followed by
  TwoSum, a quotient as ``m * b = a``, a square root as ``m * m = a``, a conversion by comparing
  integers. On a tie the RMM result is the result rounded away from zero (RUP for a positive, RDN
  for a negative value) with that computation's flags, otherwise the RNE result and flags.
  Tininess needs no separate treatment: at a tie both results and their 24-bit roundings with
  an unbounded exponent agree.
* Tininess: RISC-V detects tininess after rounding, and so does x86 SSE; the reference relies on
  it. The host check (run before every seed and in ``model_kat``) verifies that MXCSR has
  flush-to-zero and denormals-are-zero clear, that the rounding mode takes effect, that an exact
  subnormal product raises no flag, and that ``(1 + 2^-23) * 2^-126 (1 - 2^-23)`` =
  ``2^-126 (1 - 2^-46)`` gives ``0x0080_0000`` with NX and without UF in RNE (it rounds to
  ``2^-126`` at 24 bits with an unbounded exponent, so it is not tiny after rounding); a host that
  detected tininess before rounding would set UF. ``model_kat`` adds the same product in RTZ and
  RDN (tiny, UF and NX, ``0x007F_FFFF``), ``(1 - 2^-24) * 2^-126`` (tiny in every mode), and the
  fused ``2^-126 - 2^-160`` (NX only in RNE and RUP, UF in RTZ).
* FCVT.W.S and FCVT.WU.S round with the host's ``nearbyint`` (RMM: the RNE value unless the
  fraction is exactly one half, then away from zero) and saturate by the page's table
  explicitly, range tested on the rounded value: NaN and +inf give the upper limit, -inf the
  lower one, NV without NX; NX only for an in-range inexact value. The host conversion is not
  used, since its out-of-range answer differs.
* FMIN/FMAX (minimumNumber/maximumNumber, ``-0 < +0``, one NaN gives the other operand, NV for
  any signaling NaN), FEQ (quiet), FLT/FLE (signaling), FCLASS from its definition, the sign
  injections and moves as bit operations.

The reference was also compared, outside the project (a scratch script, not kept), with an
exact rational-arithmetic rounding of the same operations (about 600,000 finite cases, 17,000 of
them RMM ties); they agreed on every result and flag. ``model_kat`` checks 238 values worked out
by hand: ties in every mode, RMM on sums, products, fused sums, quotients and conversions,
overflow per mode and sign including the tie at ``2^128``, the tininess cases above, exact-zero
signs, the invalid cases, the FCVT saturation table (``-0.3`` and ``-0.7`` to WU, ``2^31``,
``-2^31``, ``2^32 - 256``), FMIN/FMAX, compares and FCLASS.

Structure
---------

Plain SystemVerilog classes, one per file, in ``od_fpu_tb_pkg``; the top ``od_fpu_tb``
instantiates ``od_fpu`` (npu-control configuration, default type parameters) on the interface
``od_fpu_if``.

=====================  ========================================================================
file                   content
=====================  ========================================================================
``od_fpu_ref.cc``      the reference arithmetic above (DPI-C)
``od_fpu_rng.svh``     xorshift64* pseudo-random source seeded from the seed's name (FNV-1a)
``od_fpu_instr.svh``   one instruction: RISC-V encoding, the page's operation properties, the
                       request and the request the builder must produce, result and flags
``od_fpu_kat.svh``     the hand-worked known answers (test ``model_kat``)
``od_fpu_opnd.svh``    operand generator, biased to special values and related operands
``od_fpu_model.svh``   the cycle model of the page: stage valid bits and records, forwarding
                       copy, divide and square root state, ``fflags``, ``frm``, every output
``od_fpu_cfg.svh``     the named seeds and their knobs; the events each seed must produce
``od_fpu_gen.svh``     the stimulus, one cycle at a time, and the directed streams
``od_fpu_test.svh``    drive, model step, checks, latency measurement, event counts, report
=====================  ========================================================================

Stimulated
----------

* Every operation as a legal RISC-V instruction (OP-FP, FMADD, FMSUB, FNMSUB, FNMADD), with
  random ``rd``, ``rs1``, ``rs2``, ``rs3`` fields. Rounding operations in all five static modes and
  with DYN while ``frm`` holds a legal mode (the request then carries ``frm``). Operations without
  rounding carry a random resolved mode in 30 % of the requests, which the page says they
  ignore; operands an operation does not read are random. Empty E1 slots carry random fields
  (any operation code, any mode) with ``valid = 0``.
* Operands: signed zeros, infinities, quiet NaNs (canonical and random payloads, either sign),
  signaling NaNs, the smallest and largest subnormals, random subnormals, the smallest normal
  and its neighbour, the largest finite values, ``1`` and its neighbours, ``1.5 * 2^k``, values
  near the underflow and overflow thresholds, significands with few bits, all ones, or only the
  lowest bit. Related operands: sums that cancel exactly or to a few ulps, addends of exactly or
  about half an ulp (ties), exponent differences of 0 to 30; products and quotients aimed at
  results below ``2^-126`` and down to ``2^-152``, or near ``2^128``; ``1.5 * 2^k`` multipliers on
  odd significands (ties); exact quotients; FMA addends that cancel the rounded product, or lie
  up to 50 binades below or 30 above it, or in the subnormal range; perfect squares and negative
  square-root operands; integers around ``2^24``, ``+-2^31``, ``2^32 - 1`` and with 25 to 32
  significant bits ending in a halfway pattern; floats that are integral, halfway between
  integers, between 0 and 1, ``-0.3`` and ``-0.7``, and near ``2^31``, ``2^32`` and ``-2^31``.
* Pipeline controls as the page says ``od_core`` gives them: E1 held with E2 and W advancing
  (a bubble into W), E1 and E2 held, all held; a held E1 keeps its request. On an empty E2
  only, E1 advancing while E2 is held. ``commit_i`` with every W instruction that leaves (and
  randomly while W is empty).
* Kills: ``kill_e1_i`` alone, with E1 advancing or held; flushes (``kill_e1_i`` and
  ``kill_e2_i``) with W committing or held; traps at W (W leaves without ``commit_i``, with
  ``kill_e2_i`` and ``kill_e1_i``).
* Divide and square root: the hold for 30 cycles, results waiting in E1 while E1 is held by
  another cause, cancels by ``kill_e1_i`` at random cycles (also in the done cycle and while
  waiting), the same instruction presented again in the next cycle (replay), a new start in the
  cycle after the previous one left E1.
* CSR reads every cycle (``re`` random) of 0x001 to 0x003 and of numbers the unit does not own
  (0x000, 0x004, 0x007, 0x101, 0x801, 0xC01, 0x303, 0x802, 0xF03, random); writes of 0x001,
  0x002 and 0x003 with random data (reserved ``frm`` values and junk in the upper bits
  included) while E1, E2, W and FW are empty and no divide or square root runs; writes of
  other numbers at any time.
* Reset pulses of one to three cycles under traffic, with random controls and requests during
  reset; the first reset is an asynchronous edge one time step after time zero.
* ``test_en_i`` off, on, or random per cycle. Random initial state of every register.

Directed streams:

* ``grid_specials``: every operation x every rounding mode it has x operand tuples of special
  values, issued back to back without a stall: 24 values for one- and two-operand operations
  (576 pairs), 13 values for the FMADD family (2,197 triples), 14 for FDIV, 24 + 16 for the FCVT
  to integer (the 16 are halfway and range-limit values), 20 integers for FCVT.S.W(U) and
  FMV.W.X; 58,956 instructions.
* ``ds_cancel``: divides and square roots back to back, each one cancelled at the next point of
  the sequence 0 (no cancel), 1 to 30 (cycle 30 is the done cycle), 31, 32 (while waiting after
  done), then presented again in the next cycle and run to completion, waiting 0 to 2 cycles
  after done.

Checked
-------

Every cycle, including reset cycles, three time units after the rising edge (inputs change one
unit after it), against the model:

* ``e1_hold_o`` (``req_i.valid``, FDIV or FSQRT, and not done), ``ds_busy_o`` (cycle 2 onward
  until the operation leaves E1 or is cancelled), ``ds_done_o`` (cycle 30 until it leaves or is
  cancelled);
* ``e2_valid_o``, ``e2_gpr_o``; ``e2_result_o`` and ``e2_fflags_o`` (the result and flags of a
  GPR-destination operation, 0 otherwise);
* ``fpr_we_o``, and with it ``fpr_waddr_o`` and ``fpr_wdata_o``; ``fpr_fflags_o`` (0 without a
  write); ``fpr_fwd_we_o``, and with it ``fpr_fwd_idx_o`` and ``fpr_fwd_data_o``;
* ``busy_o`` (E2, W or FW valid or a divide or square root accepted), ``frm_o``, ``fflags_o``
  (accumulated from W for GPR-destination operations leaving W committing, from FW for the
  others; never from a killed, trapped or cancelled instruction);
* ``csr_rd_rsp_o.hit`` for every number, and the data on a hit;
* ``od_fpu_pkg::fpu_req_from_instr()`` for every instruction against the request the page
  derives from the encoding (DYN resolved from ``frm``, RNE for operations without rounding).

The model is cycle exact, so the latencies are checked in every cycle: an FMA-class result is
in FW three cycles after its last E1 cycle, a GPR result in E2 in the cycle after, a divide or
square root has ``ds_done_o`` in its cycle 30. The test also measures them on the outputs and
reports the ranges: for every instruction that no stage held, the issue distance to the FPR
write (``FPU_LAT_FPR`` = 4, also for FDIV and FSQRT from their last E1 cycle) and to the GPR
result (``FPU_LAT_GPR`` = 2), and the cycle of the first ``ds_done_o`` (``FPU_DS_CYCLES`` = 30).
``thru_fpr`` and ``thru_gpr`` require one result per cycle once the pipeline is full.

A wrong result or flag of one instruction prints a reproduction line
``REPRO <op> rm=<mode> a=.. [b=..] [c=..]: expected <value> flags <NV DZ OF UF NX>, got ...``
(only the operands the operation reads); the
model then takes the observed value for that instruction, so that later results are still
compared (up to 40 reproductions), and the seed fails. Any other mismatch stops the seed at
once and prints the cycle, each mismatching output with the expected and the observed value,
the cycle's controls, the instructions in E1, E2, W and FW with their operands and results, the
divider state and the committed CSRs. The design's assertions are on; four port properties in
the top restate rules of the page (E2 valid, an FPR write or a running divide imply
``busy_o``; ``e2_gpr_o`` implies ``e2_valid_o``; ``ds_done_o`` implies ``ds_busy_o``; the
forwarding copy equals the previous cycle's write).

Each seed counts the events it was written to produce and fails if one never occurs: commits of
every operation it issues, every rounding operation in every mode (``mix_a``, ``mix_b``), each
flag, RMM ties that differ from RNE, subnormal results, back-to-back issue, holds of E1, E2
and W, bubbles, E1 advancing into a held empty E2, kills of E1 and E2, traps at W, flushes with
commit, divide/square-root completions, waits after done, cancels, restarts and back-to-back
starts, cancels in each cycle 1 to 30 (``ds_cancel``), CSR writes of each number, DYN requests,
ignored modes, resets while busy, ``test_en_i`` while busy, measured latencies, and a minimum
number of committed instructions.

Seeds
-----

=================  ================================================================================
seed               emphasis (cycles; committed FP instructions)
=================  ================================================================================
``grid_specials``  the grid stream (90,862; 58,956)
``mix_a``          every operation, moderate stalls, kills, traps, cancels (150,000; 78,129)
``mix_b``          more special operands, DYN in 30 %, ``test_en_i`` random (150,000; 77,905)
``fma_heavy``      the FMADD family with related addends (150,000; 122,713)
``addmul_heavy``   FADD, FSUB, FMUL with related operands (150,000; 122,515)
``cvt_cmp``        conversions, compares, FMIN/FMAX, FCLASS, sign injection, moves
                   (120,000; 97,889)
``under_over``     arithmetic aimed at the underflow and overflow ranges (150,000; 55,110)
``thru_fpr``       one FPR-destination pipelined operation per cycle, no stall (50,000; 49,995)
``thru_gpr``       one GPR-destination operation per cycle, no stall (50,000; 49,995)
``stall_dense``    E1, E2 and W holds at 12 to 15 %, loose E1, waits after done (80,000; 33,454)
``kill_dense``     kills of E1 (8 %), flushes (4 %), traps (4 %), cancels (80,000; 38,380)
``ds_dense``       mostly FDIV and FSQRT, random cancels and restarts (150,000; 3,513)
``ds_cancel``      the cancel sweep (60,000; 1,279, with 827 cancels)
``reset_traffic``  reset pulses about every 170 cycles (80,000; 41,911)
``csr_dyn``        CSR writes whenever the unit is empty, DYN in 70 %, ``test_en_i`` on
                   (80,000; 27,939)
``model_kat``      the reference's known answers and host check (no simulation of the design)
=================  ================================================================================

About 860,000 FP instructions in all, every one compared.

Not covered
-----------

* Requests the page excludes: an operation code above 0x17 or a mode above 4 with
  ``valid = 1``, a request that changes while E1 holds it, and control combinations against the
  rules (lockstep, ``kill_e2_i`` without ``kill_e1_i``, a W leaving without commit and without
  ``kill_e2_i``, ``e1_adv_i`` while ``e1_hold_o``, CSR writes of the unit's numbers with an
  instruction in flight). ``e2_adv_i`` with ``w_adv_i`` low while E2 holds an instruction and W
  is empty is not driven either: by the page's update rules the instruction would be lost, and
  ``od_core`` never stalls W without stalling E2.
* ``fpr_waddr_o``/``fpr_wdata_o`` without ``fpr_we_o``, ``fpr_fwd_idx_o``/``fpr_fwd_data_o``
  without ``fpr_fwd_we_o`` and ``csr_rd_rsp_o.rdata`` without ``hit`` (unspecified).
* The integration in ``od_core``: decode of the F instructions, operand forwarding into
  ``req_i``, the FPR file and its FLW write priority, the scoreboard, the retire record. The
  top-level suite covers those.
* Internal records (the 76-bit window, carry-save rows, the divider's remainder) are checked
  only through the outputs and the design's own assertions. Timing and the clock gating's power
  behaviour are not checked; ``test_en_i`` only shows that gating never changes the function.
  The simulator is two-state: X propagation is not checked; random initial state replaces it.
* Exhaustive operand spaces: random and directed operands only; no coverage database is
  collected, the event counts are this testbench's coverage.
* The reference relies on the host: it runs only where the host arithmetic passes the host
  check (x86-64 SSE or another IEEE 754 host that detects tininess after rounding); elsewhere
  every seed fails, it never passes silently.

Results
-------

Run with ``dv/unit/fpu/run.sh`` (Verilator 5.052, x86-64 host) on the current ``rtl/fpu``:
10 passed, 6 failed; about 26 seconds on 8 processors including the build (45 seconds of
processor time). No result, flag, latency or control output differs from the model in any
seed. The six failures are one design failure: the design assertion
``a_cvt_no_round_large`` of ``od_fpu_cvt`` ("fraction bits on an integer-valued operand") fires
at the first rising edge, while ``rst_ni`` has been low since the asynchronous reset edge, for
7 of 16 random initial states (``+verilator+seed`` 1, 4, 6, 7, 9, 12, 13), so it is neither
disabled in reset nor limited to reset-initialized state. Reproduction:
``Vod_fpu_tb +test=thru_gpr +verilator+rand+reset+2 +verilator+seed+1``. The six seeds it
stops (``mix_b``, ``addmul_heavy``, ``cvt_cmp``, ``thru_fpr``, ``kill_dense``, ``ds_dense``) pass
with other initial states (``+verilator+seed+101``); the figures of the table come from those
runs. The measured latencies are the page's in every seed: FPR issue distance 4 (FDIV and FSQRT
4 from the last E1 cycle), GPR 2, ``ds_done_o`` in cycle 30 for every operand; ``thru_fpr``
writes 49,995 FPR results in 50,000 cycles and ``thru_gpr`` gives 49,997 GPR results.

The testbench's sensitivity was checked with 42 one-line faults (operator and constant
changes on lines drawn at random from ``rtl/fpu``, outside the assertions, on copies outside the
repository; 6 more did not compile): all 42 made at least one of ``grid_specials``, ``mix_a``,
``ds_cancel``, ``reset_traffic``, ``thru_fpr``, ``kill_dense`` and ``csr_dyn`` fail.
