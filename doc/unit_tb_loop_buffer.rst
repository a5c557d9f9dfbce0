Loop-buffer unit testbench
==========================

This page describes the unit testbench of the loop buffer ``od_loop_buffer``
(``dv/unit/loop_buffer``): what it stimulates, what it checks and what it does not. It is written
from the loop-buffer page (port list, cycle model, executed bit and hardware loops, lock mode,
unlock and invalidate, debug read port, interface notes), with the fetch and align pages and the
hardware-loop page for the context in which the ports are driven, and the configuration struct
of ``od_pkg`` (``lb_lines``, ``lb_ways``, ``itcm_bytes``, ``itcm_base``). The expected values
come from the testbench's own model and from checks that use only the inputs; nothing is taken
from the RTL, whose port list is the only part of it the testbench was written against.

Running
-------

``dv/unit/loop_buffer/run.sh`` builds the testbench twice from a clean checkout with Verilator
(``--binary --timing --assert``, ``--x-assign unique --x-initial unique``) from
``rtl/pkg/pkg.f``, ``rtl/common/common.f`` and ``rtl/align/od_loop_buffer.sv``, all paths
relative to the repository root: once for npu-control (32 lines, 4 ways, 8 sets, 10-bit tags)
and once with ``+define+OD_LB_SENSOR`` for sensor-hub (8 lines, 2 ways, 4 sets, 8-bit tags).
Verilator warnings are fatal, so that an elaboration-time ``$error`` of a parameter check stops
the build. Build output goes to ``$OD_UNIT_BUILD/loop_buffer`` (default
``build/unittb/loop_buffer``). The script runs every test each binary lists (``+list``), each
with ``+verilator+rand+reset+2`` (random initial value of every register) and a fixed
``+verilator+seed``, prints one ``PASS``/``FAIL`` line per test and configuration with the
command that reruns a failing one, and ends with the line ``N passed, N failed``; it exits
nonzero on any failure, a build that fails included.

Structure
---------

Plain SystemVerilog classes, one per file, in ``od_lb_tb_pkg``; the configuration and the
types are in ``od_lb_tb_types_pkg``. The top ``od_lb_tb`` instantiates ``od_loop_buffer`` twice
(``NumLookup`` = 7, as fetch connects it, ``KillCand`` = 0: every candidate with the bypass and
the victim exclusion) on the interface ``od_lb_if``: ``u_dut`` takes every
input, ``u_twin`` the same inputs with ``dbg_req_i`` tied low.

==========================  =====================================================================
file                        content
==========================  =====================================================================
``od_lb_tb_types_pkg.sv``   configuration choice, the derived sizes (``Sets``, ``IdxW``,
                            ``WayW``, ``ItcmW``, ``TagW``) computed as the page defines them, the
                            input, expectation, program-line and directed-step structs
``od_lb_rng.svh``           xorshift64* pseudo-random source seeded from the seed's name (FNV-1a)
``od_lb_cfg.svh``           the named seeds, their knobs and the events each must produce
``od_lb_model.svh``         the cycle model of the page: per line tag, ``V``, ``E``, ``L``, data
                            and a "defined" flag, per set the fill pointer, the F2 register and
                            the debug response register; ``eval()`` gives a cycle's outputs,
                            ``step()`` applies the end-of-cycle updates in the page's order
``od_lb_prog.svh``          fetch programs: straight code, single and nested hardware loops,
                            locked while-loops, control writes between segments
``od_lb_dir.svh``           the directed scenarios with expectations worked out by hand
``od_lb_gen.svh``           the stimulus of one cycle in random, program and directed mode
``od_lb_meas.svh``          checks that do not use the model: the executed-bit property and
                            the targets (see Checked)
``od_lb_test.svh``          drive, compare, events, report
==========================  =====================================================================

Inputs change one time unit after the rising edge; an asserted reset takes effect at once (the
model is reset in the same time step, as the asynchronous reset acts). Outputs are compared two
units later. The model then takes the cycle's inputs at the rising edge. At time 0 the reset is
first released for one time unit and then asserted, so that its falling edge resets the design
from its random initial state.

Stimulated
----------

Random mode (every input drawn each cycle):

* F1 line from a pool of ITCM lines (contiguous runs and scattered lines, or lines of one or two
  sets only), the last 24 lines fetched, the lines resident in the buffer, the F2 line itself
  (the bypass when it allocates), the line in the way the F2 allocation is about to overwrite,
  a non-ITCM line with the set and tag bits of a resident line (``itcm_bytes`` above it, or a
  high address bit set), and any address; ``lk_fire_i`` random (stalls).
* ``lk_cand_i``: the F1 line at a random index, the other six candidates random lines (the
  F2 line, the next line, pool, history, resident lines, any address), ``lk_sel_i`` one-hot on
  the F1 line. ``lk_sel_i`` = 0 (the F1 address is none of the candidates) with the candidates
  changed so that none equals the F1 line, only when the model says the line cannot hit (see
  Reading of the page).
* ``f2_kill_i`` and ``f2_fault_i`` random, also in cycles without an F2 line; ``f2_wdata_i`` is
  the ITCM image of the F2 line when the ITCM was read (the F2 line did not hit), random data
  otherwise and in half of the killed or faulting cycles. The image is a hash of the line address
  and a generation number that changes at every invalidate all, so stale data cannot match.
* Loop inputs re-drawn at random times: arm bits, ranges around resident or pool lines with random
  halfword offsets of start and last parcel, empty ranges (last line below the start line), the
  whole address space.
* Lock mode phases, unlock all and invalidate all pulses at any time (also in the cycle of a
  lookup hit, of an allocation, of each other), debug reads of random lines, of the F2 line's
  set, and scans of every line.
* Reset pulses of one to three cycles under traffic; ``test_en_i`` off, on or random per cycle.

Program mode (fetch programs, one line per F1 fire):

* Straight code in the ITCM (1 to ``3 x lb_lines`` lines) and outside it.
* Single hardware loops (either loop register set) of 1 to 40 lines with 1 to 6 passes, a third
  of them of 1 to 3 lines and a third that fit in the buffer; nested loops with 0 to 4 lines
  before and after an inner body of 1 to 32 lines. ``hwl_arm_i`` of a loop is 1 while the line
  in F2 belongs to any pass but the loop's last ("the next arrival at the end takes the back
  edge"); the start and last-parcel registers keep their values between loops, and start and
  last lie at random halfwords of their lines.
* Locked while-loops: one ``odlbctl`` write that invalidates (in 30 % also unlocks) and sets
  lock mode, one pass of a body of 1 to 40 lines (``prog_while``: 1 to ``lb_lines + 4``), lock
  mode off, then ``2 x`` to ``4 x lb_lines`` lines of other code (straight code, in and outside
  the ITCM, and short loops), then 1 to 4 more passes of the body.
* Control writes between segments: invalidate, unlock, both, or lock mode on for one segment
  followed by lock mode off and an unlock or invalidate two segments later. A control write is
  applied with the refetch that follows it: the line after the write reaches F1 only in the next
  cycle, and a younger line already fetched is killed in F2.
* F1 stalls, F2 kills with a refetch of the killed line in the same cycle, reset pulses (fetch
  then restarts from the lost F2 line), random debug reads, ``test_en_i``.
* ``fir`` and ``fir_stall``: only the shape of the FIR of the acceptance test: an outer loop
  over samples (4 to 16 passes) around a tap loop of 1 to 4 lines (8 to 32 passes) with 1 to 3
  lines before and after it, tap loops alone (16 to 64 passes), and single loops of up to
  ``lb_lines`` lines; ``fir`` fires every cycle with no kill and no control write.
* ``prog_sweep``: single loops of every body length 1 to 40 in turn, 3 or 4 passes, no kill.

Directed mode (``directed``), in one set, with every expected hit, F2 hit and debug response
also worked out by hand from the page:

1. one-line loop: the first fetch misses, the second hits through the bypass, the third hits
   from the array with ``f2_hit_o``; the line reads ``E`` = 0 while the loop is armed and 1 after
   the last pass;
2. fill order: after invalidate all, ``lb_ways + 1`` lines go to the invalid ways in circular
   order from the fill pointer, the last one replaces the oldest line; debug reads of every way;
3. a set full of held lines: a miss passes through (the next fetch of it misses again), the held
   lines still hit; after the release the line is allocated;
4. a set full of locked lines passes through until unlock all; debug reads show ``L`` before and
   after the unlock;
5. a hit in the cycle of invalidate all delivers ``f2_hit_o`` and its data in the next cycle,
   while the same line then misses;
6. the line in the way that the F2 allocation overwrites does not hit in that cycle, and is
   allocated again into the next way;
7. a non-ITCM line with the set and tag bits of a resident line misses;
8. reset empties the buffer;
9. a debug read in the allocation cycle shows the way before the allocation, the next read
   after it;
10. unlock all and invalidate all in the cycle of an allocation act on the allocated line (its
    line address stays readable after the invalidation).

Checked
-------

Every cycle, including reset cycles, against the model:

* ``lk_hit_o`` and ``evt_hit_o``;
* ``f2_hit_o``, and ``f2_rdata_o`` when ``f2_hit_o`` is expected; ``f2_rdata_o`` is also compared
  with the ITCM image of the line as it was when F1 requested it (a check that does not depend
  on the model);
* ``dbg_valid_o``; ``dbg_v_o``, ``dbg_e_o``, ``dbg_l_o`` once a response was registered since
  the last reset; ``dbg_line_o`` and ``dbg_data_o`` when the line read was allocated since the
  last reset (also after it was invalidated);
* the twin's ``lk_hit_o``, ``evt_hit_o``, ``f2_hit_o``, ``f2_rdata_o`` on a hit against the
  same expected values, and its ``dbg_valid_o`` = 0: a debug read that changed any state would
  show as a difference between the two instances;
* in directed mode, the values worked out by hand as well.

Allocation effects (victim choice, fill pointer, ``E``, ``L``, tag and data written) are visible
through later hits and misses, through the data delivered, and through the debug reads, which
in most seeds read a line in 30 % of the cycles (``rand_dbg``: every cycle).

Without the model (``od_lb_meas``):

* Executed-bit property, on every debug read of a valid line (16,000 to 190,000 per random or
  program seed): its ``E`` must be 0 exactly when the line's last use (F2 line not killed, no
  fault) was held (an armed loop whose line range contains it) and no cycle since had every arm
  bit at 0. Only the inputs enter this check.
* FIR acceptance target "no ITCM reads after the first iteration": in every hardware-loop nest
  whose lines fit in the ways it can take (per set, the nest's lines at most the ways that are
  not locked or held by other lines when the nest starts; always so after invalidate all for a
  nest of up to ``lb_lines`` contiguous lines), every F1 fetch of a line already used in this
  nest must hit, that is, must not read the ITCM.
* Per-pass count: in every middle pass (neither the first nor the last) of a single loop, the
  lines that hit must number, summed over the sets, ``min(body lines of the set, ways free when
  the loop started)``: held lines are never evicted by their own loop's later lines, and a body
  longer than the buffer passes its other lines through.
* Locked while-loop: every fetch of a body that fits in the buffer, in the passes after the
  locked pass, must hit, whatever code ran in between.

A reset voids these measurements for the segments issued before it. The design's assertions are
on; six port properties in the top restate rules of the page (``evt_hit_o`` is
``lk_fire_i & lk_hit_o``, ``f2_hit_o`` is the registered hit of a fired line and 0 after a cycle
without a fire, ``dbg_valid_o`` is the previous ``dbg_req_i``, a hit needs an ITCM line and a
selected candidate).

The run stops at the first cycle with a mismatch and prints the seed, the cycle, each
mismatching output with the expected and the observed value, every input of the cycle, the
model's F2 register and decisions (hold, use, miss, allocation, victim), the lookup result
(bypass, masked way) and the model's content of the sets of the F1 and the F2 line.

Each seed counts the events it was written to produce and fails if one never occurs: F1 hits,
allocations into an invalid way and evictions, pass-through in a set full of held lines and in a
set full of locked lines, bypass hits, masked victim lookups, held and free uses, releases,
kills of hit and missed lines, faults, locked allocations, unlock and invalidate pulses, a hit
in an invalidation cycle, an allocation in an invalidation cycle, non-ITCM lookups and aliases,
``lk_sel_i`` = 0, resets under traffic, allocations with ``test_en_i``, debug reads of valid
lines; in program mode the measured nests (single, nested, one-line), loops longer than the
buffer, locked while-loop reruns, and a minimum number of measured fetches and passes.

Seeds
-----

Each seed runs in both configurations, 200,000 cycles unless stated.

==================  ==============================================================================
seed                emphasis
==================  ==============================================================================
``directed``        the ten scenarios above (about 100 to 130 cycles, 56 to 72 checks by hand)
``rand_mix``        all random stimulus at moderate rates
``rand_conflict``   pool of ``6 x lb_ways`` lines in two sets: evictions, victim order, masking
``rand_lock``       long lock-mode phases, rare unlock and invalidate: sets full of locked lines
``rand_ctl``        kills (15 %), faults (10 %), unlock and invalidate pulses, loop changes
``rand_reset``      reset pulses about every 250 cycles, ``test_en_i`` random
``rand_dbg``        a debug read every cycle
``rand_alias``      non-ITCM aliases and any addresses, ``lk_sel_i`` = 0 often
``rand_scan``       ``test_en_i`` = 1, a fire every cycle
``prog_loops``      single and nested loops, straight code, few control writes
``prog_while``      mostly locked while-loops with other code in between
``prog_mix``        all segments, kills (6 %), control writes after a quarter of the segments
``prog_sweep``      single loops of 1 to 40 lines in turn
``prog_reset``      program mode with reset pulses and ``test_en_i`` random
``fir``             FIR-shaped nests, a fire every cycle, no kill
``fir_stall``       FIR-shaped nests with stalls (30 %) and kills (3 %)
==================  ==============================================================================

Reading of the page
-------------------

Where the page leaves room, the testbench reads it as follows.

* ``lk_sel_i`` = 0 while the F1 line is in the buffer (or is the line being allocated) would
  allocate the line a second time and break "a line is never held twice"; the interface notes
  say fetch gives every F1 source that can hit as a candidate, and the boot address needs none
  because the buffer is empty. The testbench therefore drives ``lk_sel_i`` = 0 only for lines
  that cannot hit, and treats a line held twice in its model as a testbench fault.
* Tags and data are not reset and "a line that was never allocated since reset has an undefined
  tag and data": after a reset the line address and data of the debug port are compared only for
  lines allocated since that reset, although the registers keep their values through a reset.
* The reset list names ``dbg_valid_o`` but not the other fields of the response register, which
  "hold until the next response": they are compared only once a response was registered since
  the last reset, and then in every cycle, also while ``dbg_valid_o`` is 0.
* ``f2_rdata_o`` is a don't-care without ``f2_hit_o`` and is not compared then.
* The ``E`` rules apply to every line, valid or not: a use of a line that invalidate all cleared
  in its F1 cycle still writes its ``E``, and the release sets ``E`` of invalid lines too (so
  after reset ``E`` reads 1 as soon as a cycle without an armed loop has passed). The design
  agrees.
* ``hwl_arm_i`` "as fetch sees them": per loop, 1 while the line in F2 belongs to a pass that is
  not the loop's last; in cycles without an F2 line the arm bits of the next line to reach F2.
* Control writes: the hardware-loop page applies ``odlbctl`` and ``LBCTL`` at commit with a
  refetch; the fetch page shows a redirect target in F1 one cycle after the redirect. Program
  mode therefore never fetches in the cycle of a control write; random mode does, and the page's
  rule for that case (a hit in the invalidation cycle still delivers its data) is checked there.
* The page's recipe for locking a while-loop ("invalidates (or unlocks) first, sets lock mode,
  runs the loop once"): with an unlock only, body lines that are still in the buffer hit during
  the locked pass and keep ``L`` = 0 ("a line that hits while lock mode is on keeps its L"), so
  they are not locked and later code can evict them. The while-loop target is therefore measured
  after an invalidation (with or without unlock); the unlock-only recipe is not a guarantee and
  the page should say so.

Not covered
-----------

* Configurations other than the two shipped ones: ``NumLookup`` other than 7, a ``KillCand`` other than 0 (the lookup
  without the bypass of ``od_core_fe``'s two redirect candidates runs only at the top level), a
  fully associative
  or direct-mapped buffer (``IdxW`` or ``WayW`` of 0, the one-bit ports whose bit is ignored),
  ``itcm_base`` other than 0 (both configurations place the ITCM at 0, so the upper bits of
  ``dbg_line_o`` and the ``in_itcm`` window are only checked with a base of 0), and the
  elaboration checks (no illegal configuration is built).
* Stimulus the page excludes: a select that is not one-hot or zero, a selected candidate that
  differs from ``lk_line_i``, ``lk_sel_i`` = 0 for a line that can hit, X on control inputs.
  The design's assertions cover those and the testbench never drives them.
* The clock gate's power behaviour (no array clock while a loop runs from the buffer) is not
  measured; only that ``test_en_i`` never changes the function.
* "Hit or miss never changes the cycle count" is a property of fetch and the TCM arbiter (the
  unit has no stall output); it is not checked here.
* The integration with ``od_fetch``, ``od_hwloop`` and debug (which registers drive the
  candidates, the arm bits as the hardware-loop unit computes them, the refetch after control
  writes, the FIR program itself at the top level). The align page's section on the loop-buffer
  interfaces describes an earlier interface (lookup valid, RAM read in F1, ``E`` set when the
  align unit frees an entry, a hold signal per address, a word select on the debug port); the
  testbench follows the loop-buffer page.
* Timing is not checked. The simulator is two-state: X propagation is not checked; random
  initial state replaces it. No coverage database is collected; the event counts are the
  coverage of this testbench.

Results
-------

Run with ``dv/unit/loop_buffer/run.sh`` (Verilator 5.052) on the current
``rtl/align/od_loop_buffer.sv``: 32 passed, 0 failed (16 seeds in each configuration); the same
with four other values of ``+verilator+seed`` per test (128 runs). Measured targets:

=====================  ===========================  ===========================  ==================
seed                   nest fetches after first     locked while-loop fetches    middle passes
                       use (all hit)                after the locked pass        counted
                                                    (all hit)
=====================  ===========================  ===========================  ==================
npu ``fir``            191,719                      --                           6,428
npu ``fir_stall``      134,349                      --                           4,481
npu ``prog_while``     25,867                       24,015                       1,747
npu ``prog_sweep``     75,046                       --                           3,392
sensor ``fir``         163,950                      --                           6,494
sensor ``prog_while``  3,807                        11,338                       1,962
=====================  ===========================  ===========================  ==================

In ``fir`` (npu-control) 191,735 of 200,000 fetches hit: the misses are the first iteration of
each nest and the straight code between nests. No design failure was found. To see that the
checks can fail, each of 17 single changes of the model's rules (victim order, fill pointer,
hold range, release, bypass, victim mask, use, lock, ITCM window, hold compare on parcels
instead of lines, replaceable rule, kill, fault, allocation ``E``, invalidation of the allocated
line, debug capture, one loop only) was run against the design and failed in several seeds; and
with the model comparison switched off, a design that never sees the arm bits, the lock mode, or
a shifted loop start failed the model-free checks (executed-bit property, per-pass count, locked
while-loop target). The whole run takes about one minute on 8 cores, including both builds.
