MAC unit testbench
==================

This page describes the unit testbench of the MAC unit ``od_mac`` (``dv/unit/mac``): what it
stimulates, what it checks and what it does not. It is written from the MAC unit page (port list,
request encoding, stage occupancy, forwarding, commit, CSR access, predicate read port,
shadow-stack hooks), the instruction-set page (MAC group, custom-3 ``f3 = 110``, accumulator
operations ``f3 = 111``, dynamic flags, further rules), the registers page (``acc0l`` to
``acc3h``, ``odflags`` [11:8]) and the request types of ``od_mac_pkg``. The expected values come
from the testbench's own model; nothing is taken from the RTL.

Running
-------

``dv/unit/mac/run.sh`` builds the testbench from a clean checkout with Verilator
(``--binary --timing --assert``, ``--x-assign unique --x-initial unique``) from
``rtl/pkg/pkg.f``, ``rtl/common/common.f`` and ``rtl/mac/mac.f``, all paths relative to the
repository root. Verilator warnings are fatal, so that an elaboration-time ``$error`` of a
parameter check (which Verilator reports as a warning) stops the build. Build output goes to
``$OD_UNIT_BUILD/mac`` (default ``build/unittb/mac``). The script runs every test the binary
lists (``+list``), each with ``+verilator+rand+reset+2`` (random initial value of every register)
and a fixed ``+verilator+seed``, prints one ``PASS``/``FAIL`` line per test with the command that
reruns a failing one, and ends with the line ``N passed, N failed``; it exits nonzero on any
failure, a build that fails included.

Structure
---------

Plain SystemVerilog classes, one per file, in ``od_mac_tb_pkg``; the top ``od_mac_tb``
instantiates ``od_mac`` (npu-control configuration, default type parameters) on the interface
``od_mac_if``.

=====================  ========================================================================
file                   content
=====================  ========================================================================
``od_mac_rng.svh``     xorshift64* pseudo-random source seeded from the seed's name (FNV-1a)
``od_mac_arith.svh``   the arithmetic of the instruction-set page as integer arithmetic on
                       64-bit values: ``P(x, y)`` with the fractional doubling and the
                       ``-1 x -1`` case, the byte dot products, the 40-bit saturation, the
                       extract with ``(t + 2^(sh-1)) >>> sh`` and the round-half-to-even rule
                       on ``f = t mod 2^sh``, saturation to 32 and 16 bits
``od_mac_kat.svh``     known answers of that arithmetic, worked out by hand from the formulas
                       (test ``model_kat``)
``od_mac_instr.svh``   one instruction: its encoding, the operation as the instruction-set page
                       decodes it, and the request fields as the MAC unit page maps them
``od_mac_model.svh``   the cycle model of the MAC unit page: committed accumulators and V
                       flags, the E2 and W stages, the expected value of every output
``od_mac_cfg.svh``     the named seeds and their knobs; the events each seed must produce
``od_mac_gen.svh``     the stimulus, one cycle at a time, and the directed streams
``od_mac_test.svh``    drive, model step, checks, event counts and the report
=====================  ========================================================================

The model's E2 instruction sees the accumulators as every older instruction leaves them: the
committed values with the writes of the W instruction applied. It does not model the two
forwarding sources of the design; it states what they must add up to.

Stimulated
----------

* Every MAC-class operation as a legal 32-bit instruction (``op4`` 0 to 10, EXTR, EXTRH, EXTRP,
  ACCRL, ACCRH, ACCWL, ACCWH, ACCCLR, ACCMV), the request built from the instruction bits by the
  page's decode. The fields an operation does not use are random, as decode would pass them
  (for example ``rnd = 11`` and any ``sh`` on a MAC-group request, any ``acc_s`` on ACCWL).
  When slot 1 holds no MAC-class instruction, ``req_i`` carries random fields with
  ``valid = 0``, half of them with the custom-3 opcode.
* Operands: random, and with a set probability 16-bit corner halves (0, 1, -1, 32767, -32768,
  -32767, 32766, 0x4000, 0xC000) and 32-bit corners (0x8000_0000, 0x7FFF_FFFF, -1, 0,
  0x8000_8000, 0x7FFF_7FFF). Integer and fractional mode for the eight operations that have it.
* Accumulator values near the 40-bit limits (written by ACCWL and ACCWH, CSR writes and
  shadow-stack restores), so that accumulates saturate at both bounds; accumulators built up by
  streams of MACs on one accumulator.
* Forwarding: MAC-class instructions every cycle on one accumulator (``fwd_dense``), mixes of
  accumulators (each instruction reuses the previous one's accumulator with a set probability),
  readers of an accumulator committed in the cycle before, ACCWH and ACCMV reading a value in W.
* Pipeline controls as the MAC unit page says ``od_core`` gives them: E1 held with E2 and W
  advancing (a bubble into W), E1 and E2 held, all held; a held E1 keeps its request. On an empty
  E2 only, E1 advancing while E2 is held (``loose_ctl``; legal by the page's rules).
  ``e1_pred_off_i`` is random in cycles where it is not registered.
* Kills: ``kill_e1_i`` alone (interrupt, older mispredict), with E1 advancing or held; traps at
  W (``kill_e1_i``, ``kill_e2_i``, W leaves without ``commit_i``); flushes with a committing W.
  ``commit_i`` is also driven while W is empty (a slot-1 instruction of another unit commits).
* Predicated-off instructions of every kind.
* CSR reads every cycle at random numbers (0x830 to 0x837, 0x800 and numbers the unit does not
  own, including 0x030, 0x430, 0x870, 0xB30 with the same low bits), ``re`` random. CSR writes of
  ``acc{i}l``, ``acc{i}h`` (with junk in bits [31:8]) and ``odflags`` while E2 and W are empty;
  writes of other numbers at any time; address and data changing without ``we``.
* ``ss_restore_i`` on an empty unit, with random values; ``ss_acc_i`` and ``ss_v_i`` random in
  every other cycle.
* Reset pulses of one to three cycles under traffic, with random controls during reset.
* ``test_en_i`` off, on, or random per cycle.
* Random initial state of every register; the accumulators are not reset, so after the first
  reset the model takes their values once from ``ss_acc_o``; the V flags must read 0.

Directed streams:

* ``grid_corners``: every MAC-group operation x integer and fractional mode (not for the dot
  products) x 10 ``rs1`` words x 10 ``rs2`` words (nine corners and one random) x three
  accumulator classes (small, within 2^32 of the upper limit, within 2^32 of the lower limit),
  5,700 cells, each set up by ACCWL and ACCWH of the accumulators it reads. All cells must commit.
* ``extract_sweep``: EXTR, EXTRH and EXTRP x shift 0 to 31 x truncate, two's-complement and
  convergent rounding x saturation off and on x four value classes (an exact rounding tie, one
  next to a tie, a value on a 32- or 16-bit saturation bound, a random or extreme value),
  2,304 cells, each accumulator set up by ACCWL and ACCWH just before the extract (so the
  extract reads a value forwarded from W or just committed). All cells must commit.

Checked
-------

Every cycle, including reset cycles, three time units after the rising edge (inputs change one
unit after it):

* ``acc_wr_e1_o`` (from ``req_i``, not masked by kills or the predicate), ``e2_valid_o``,
  ``acc_wr_e2_o`` (0 when predicated off), ``w_acc_we_o`` (0 when W is empty), ``busy_o``;
* ``e2_result_o``: the GPR result of EXTR, EXTRH, EXTRP, ACCRL, ACCRH, also while E2 is held and
  also for a predicated-off instruction (the page gives no exception); 0 for other operations
  and an empty E2;
* ``e2_dflags_o``: ``z`` = (``e2_result_o`` = 0) and ``s`` = its bit 31 as the port list defines
  them, ``v`` = the extract saturated (0 for ACCRL, ACCRH, other operations, an empty E2);
* ``w_acc_wdata_o`` [0] and, for dual operations, [1], for every written accumulator;
* ``pr_dflags_o`` for a random ``pr_idx_i`` every cycle: the W lane's value and V when W writes
  that accumulator, else the committed value and V;
* ``csr_rd_rsp_o.hit`` for every number, and the data on a hit (``acc[i][31:0]``,
  ``sext32(acc[i][39:32])``, committed values);
* ``acc_v_o`` and ``ss_acc_o`` against the committed model state, so that every commit, every
  killed, trapped or predicated-off instruction (which must change nothing), every CSR write,
  restore and reset is checked in the cycle after it;
* ``od_mac_pkg::mac_req_from_instr()`` against the testbench's decode of the same bits.

The run stops at the first cycle with a mismatch and prints the seed, the cycle, each mismatching
output with the expected and the observed value, the cycle's controls, the instructions in E1, E2
and W with their operands, and the committed accumulators and the values the E2 instruction
sees. The design's assertions are on; four port properties in the top restate rules of the page
(``e2_valid_o`` implies ``busy_o``, no ``acc_wr_e2_o`` with an empty E2, two W writes are an
even/odd pair, W writes imply ``busy_o``).

Each seed counts the events it was written to produce and fails if one never occurs: commits of
every operation, fractional commits of every operation that has the mode, accumulate saturation
at both bounds, product saturation, extract saturation, rounding ties, W-to-E2 forwarding,
MAC-to-MAC forwarding, a read of an accumulator committed the cycle before, a held E2 whose W
source commits meanwhile, holds of E2 and W, bubbles, kills in E1 and E2, traps at W, flushes
with commit, predicated-off commits, CSR writes of each kind, restores, resets while busy,
predicate-port reads of a W value, ``test_en_i`` while busy, and the minimum number of committed
instructions. ``model_kat`` checks 74 hand-computed values of the model's arithmetic.

Seeds
-----

=================  ================================================================================
seed               emphasis (20,000 cycles, 9,000 to 20,000 committed instructions unless stated)
=================  ================================================================================
``mix_a``          all of the stimulus above at moderate rates, bursts with idle gaps
``mix_b``          more extracts and moves, reset pulses, ``test_en_i`` random
``fwd_dense``      one MAC-class instruction every cycle, 90 % on the previous accumulator, no stall
``stall_dense``    E1, E2 and W holds at 15 % each
``kill_dense``     kills of E1 (10 %), traps (5 %), flushes with commit (3 %)
``pred_dense``     40 % predicated off
``sat_edge``       accumulators near the limits, corner operands, fractional mode
``csr_ss``         CSR writes and restores whenever the unit is empty
``reset_traffic``  reset pulses about every 170 cycles
``test_en_on``     ``test_en_i`` = 1
``loose_ctl``      E1 advancing into a held, empty E2
``grid_corners``   the grid stream (about 25,000 cycles, 20,700 instructions)
``extract_sweep``  the extract sweep (about 10,000 cycles, 8,400 instructions)
``model_kat``      the model's known answers (no simulation of the design)
=================  ================================================================================

Not covered
-----------

* Illegal requests with ``valid = 1`` (odd index for a dual operation or EXTRP, ``frac`` on a
  dot product, ``rnd = 11`` on an extract, ACCMOV operation above 5): decode never presents them
  and the page leaves the behaviour unspecified.
* Control combinations the page excludes (lockstep, ``kill_e2_i`` without ``kill_e1_i``, a W
  leaving without commit and without ``kill_e2_i``, CSR writes or restores with E2 or W
  occupied, a CSR write and a restore in the same cycle, CSR writes or restores during reset),
  and ``e2_adv_i`` with ``w_adv_i`` low while E2 is empty: the page says the W record captures
  E2 at ``e2_adv_i`` while ``W.valid`` holds, which leaves that case unclear, and ``od_core``
  never drives it.
* ``w_acc_wdata_o`` [1] for a single write and ``csr_rd_rsp_o.rdata`` without ``hit``
  (unspecified; ``od_csr`` masks the data with ``hit``).
* The clock gating's power behaviour (that an idle unit clocks no datapath register) is not
  measured; only that gating never changes the function (``test_en_i`` on, off and random).
* The integration in ``od_core``: operand forwarding into ``req_i``, the predicate evaluation on
  ``pr_dflags_o``, the D interlock of the predicate rule, the retire record. The top-level
  suite covers those.
* Internal carry-save forms and the E1 product sums are checked only through the outputs and
  the design's own assertions. Timing is not checked. The simulator is two-state: X propagation
  is not checked; random initial state replaces it.
* No coverage database is collected; the event counts above are the coverage of this
  testbench.

Results
-------

Run with ``dv/unit/mac/run.sh`` (Verilator 5.052) on the current ``rtl/mac``: 14 passed,
0 failed. All of the events above occur in every seed that requires them; ``fwd_dense`` commits
19,997 instructions in 20,000 cycles (999 per 1,000 cycles, the unit never holds);
``grid_corners`` commits all 5,700 cells and ``extract_sweep`` all 2,304. The whole run takes
about 15 seconds including the build. No design failure was found.
