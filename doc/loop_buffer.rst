Loop buffer
===========

This page is the specification and microarchitecture of ``od_loop_buffer``
(``rtl/align/od_loop_buffer.sv``), the set-associative buffer of fetch lines between the ITCM and
the fetch queue. It follows the instruction buffer of the thesis "Scalable DSP Core Architecture
Addressing Compiler Requirements" (its publications on the align unit and on the scalable
instruction buffer: buffer cell with executed and valid bits, fetch suppressed when the fetch
address is found, loop handling that keeps the executed bits of a loop body cleared until the
last iteration, a circulating fill pointer). Differences from the reference: the buffer is
set-associative instead of fully associative, lines can be locked, and the fetch queue of the
align unit holds its own copy of every line, so the executed bit protects lines for reuse, not
lines waiting for decode. Fetch (``od_fetch``) drives the lookup and the fill, the hardware-loop
unit (``od_hwloop``) supplies the loop ranges and the control of ``odlbctl`` and ``LBCTL``, debug
reads through a side-effect-free port. Types are in ``rtl/pkg/od_pkg.sv``.

Summary
-------

* ``Cfg.lb_lines`` lines of one 64-bit fetch line each, ``Cfg.lb_ways``-way set-associative
  (32 lines, 4 ways, 8 sets in npu-control; 8 lines, 2 ways, 4 sets in sensor-hub). Only ITCM
  lines are held.
* Per line: tag, valid ``V``, executed ``E``, lock ``L``; per set: a fill pointer.
* F1: lookup of the F1 line, compared in parallel for every registered next-PC candidate of
  fetch, so that ``lk_hit_o`` (which suppresses the ITCM read) is ready early in F1.
* F2: on a hit, the line data comes from the buffer (``f2_rdata_o``); on a miss of an ITCM line,
  the line is allocated into a replaceable way at the end of F2 with the ITCM data, or passes
  through when no way is replaceable.
* A line is replaceable when it is invalid, or executed, unlocked and not lock-pending. A line
  used while a hardware loop with remaining iterations contains it stays unexecuted.
* Lock mode (``odlbctl[0]``): a line allocated while it is on becomes lock-pending
  (``P``) and is locked (``L``) when an instruction that starts in it commits; a line fetched
  only on a wrong path is never locked. Unlock all, invalidate all.
* Line pairs of fetch: the second line ``L + 1`` of a pair is looked up as well and supplies its
  data on a hit; it is never allocated or used by the pair.
* Hit or miss never changes the cycle count: fetch waits for the ITCM grant either way, the
  ITCM bank takes the cycle as a read either way (a hit only leaves its RAM unread), and the
  line reaches the fetch queue at the end of F2 either way; except that a corrected ECC word of
  fetched ITCM code is scrubbed by the first fetch that misses the buffer, which can delay one
  drain, slave or debug request of that bank by one cycle (doc/tcm.rst, Checked accesses,
  Scrub).
* Debug read port: tag, state bits and data of any line, one cycle after the request, with no
  side effect.

Parameters and derived sizes
----------------------------

``parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL`` (uses ``lb_lines``, ``lb_ways``,
``itcm_bytes``, ``itcm_base``), ``parameter int unsigned NumLookup = 6`` (number of F1
address candidates; at least 1) and ``parameter logic [NumLookup-1:0] KillCand = '0``: bit ``c``
declares that candidate ``c`` is selected only in cycles with ``f2_kill_i`` (a redirect that
discards F2), so that nothing is allocated when it is the F1 address; its lookup is then built
without the bypass hit and the victim exclusion (asserted). ``od_core_fe`` sets 7 candidates
and marks the two redirect ports.

=============  ======================================  ==============  ==============
name           value                                   npu-control     sensor-hub
=============  ======================================  ==============  ==============
``Sets``       ``lb_lines / lb_ways``                  8               4
``IdxW``       ``log2(Sets)``                          3               2
``WayW``       ``log2(lb_ways)``                       2               1
``ItcmW``      ``log2(itcm_bytes)``                    16              13
``TagW``       ``ItcmW - 3 - IdxW``                    10              8
=============  ======================================  ==============  ==============

For a line address ``a`` (``line_addr_t``, bits [31:3]): ``set(a) = a[IdxW+2:3]``,
``tag(a) = a[ItcmW-1:IdxW+3]``, ``in_itcm(a)`` is true when ``{a, 3'b000}`` lies in the ITCM
(``od_pkg::addr_region`` returns ``REGION_ITCM``). Ports whose width is ``IdxW`` or ``WayW`` are
one bit wide when that width is 0 (a fully associative or a direct-mapped buffer); the bit is
then ignored.

Elaboration checks (``$error``): the configuration passes ``od_cfg_check``; ``lb_lines`` and
``lb_ways`` are powers of two with ``lb_ways <= lb_lines``; ``TagW >= 1``; ``NumLookup >= 1``;
``lb_lines * 64 <= 4096`` (the data array stays in flops, see Microarchitecture).

Ports
-----

=====================  ====  ==========================  =========================================
port                   dir   type                        meaning
=====================  ====  ==========================  =========================================
``clk_i``              in    ``logic``                   core clock
``rst_ni``             in    ``logic``                   asynchronous reset, active low
``test_en_i``          in    ``logic``                   scan enable: data-array clock gate open
*F1 lookup (from od_fetch)*
--------------------------------------------------------------------------------------------------
``lk_cand_i``          in    ``line_addr_t[NumLookup]``  candidate F1 line addresses, each
                                                         a register or a mux of registers with
                                                         a registered select
``lk_sel_i``           in    ``logic [NumLookup]``       which candidate is the F1 address this
                                                         cycle: one-hot, or zero when the F1
                                                         address is none of them
``lk_line_i``          in    ``line_addr_t``             the F1 line address (equal to
                                                         ``lk_cand_i[c]`` when ``lk_sel_i[c]``)
``lk_fire_i``          in    ``logic``                   F1 fires: the line is requested and
                                                         moves to F2 at the end of the cycle
``lk_hit_o``           out   ``logic``                   the selected candidate hits (comb.);
                                                         fetch lowers the ITCM read with it
``lk_pair_i``          in    ``logic``                   F1 fetches a pair: the line after the
                                                         selected candidate is read as well
``lk_hit2_o``          out   ``logic``                   that second line hits (comb.)
*F2 (from and to od_fetch)*
--------------------------------------------------------------------------------------------------
``f2_kill_i``          in    ``logic``                   the F2 line is discarded this cycle
                                                         (redirect or fetch refetch)
``f2_fault_i``         in    ``logic``                   the F2 line becomes a fault line
``f2_wdata_i``         in    ``logic [63:0]``            ITCM data of the F2 line (allocation)
``f2_hit_o``           out   ``logic``                   registered: the F2 line hit in F1; fetch
                                                         takes ``f2_rdata_o`` instead of the ITCM
                                                         data
``f2_rdata_o``         out   ``logic [63:0]``            data of the F2 line when ``f2_hit_o``
``f2_hit2_o``          out   ``logic``                   registered: the second line of the F2
                                                         pair hit in F1
``f2_rdata2_o``        out   ``logic [63:0]``            its data when ``f2_hit2_o``
*commits (from od_core, W)*
--------------------------------------------------------------------------------------------------
``cm_valid_i``         in    ``logic [2]``               instruction ``k`` of the W bundle commits
``cm_line_i``          in    ``line_addr_t [2]``         line of its first parcel (``pc[31:3]``)
*hardware loops (from od_hwloop, registered there)*
--------------------------------------------------------------------------------------------------
``hwl_arm_i``          in    ``logic [1:0]``             loop ``i`` has remaining iterations as
                                                         fetch sees them
``hwl_start_i``        in    ``logic [1:0][31:1]``       loop start
``hwl_last_i``         in    ``logic [1:0][31:1]``       last parcel of the body (``end - 2``)
*control (from od_hwloop: odlbctl and LBCTL at commit)*
--------------------------------------------------------------------------------------------------
``lock_mode_i``        in    ``logic``                   lock mode (level)
``unlock_all_i``       in    ``logic``                   clear every ``L`` at the end of the cycle
``inval_all_i``        in    ``logic``                   clear every ``V`` at the end of the cycle
*debug read port*
``dbg_req_i``          in    ``logic``                   read line (``dbg_set_i``, ``dbg_way_i``)
``dbg_set_i``          in    ``logic [IdxW]``            set
``dbg_way_i``          in    ``logic [WayW]``            way
``dbg_valid_o``        out   ``logic``                   registered: response to the request of
                                                         the previous cycle
``dbg_line_o``         out   ``line_addr_t``             line address held by the line
                                                         (``itcm_base`` bits, tag, set)
``dbg_v_o``            out   ``logic``                   ``V``
``dbg_e_o``            out   ``logic``                   ``E``
``dbg_l_o``            out   ``logic``                   ``L``
``dbg_data_o``         out   ``logic [63:0]``            line data
*events*
``evt_hit_o``          out   ``logic``                   F1 fires with a hit (loop-buffer hit
                                                         counter)
=====================  ====  ==========================  =========================================

``dbg_set_i`` and ``dbg_way_i`` are ``max(IdxW, 1)`` and ``max(WayW, 1)`` bits wide.

State
-----

For each line ``(s, w)`` (set ``s``, way ``w``): ``tag[s][w]`` (``TagW`` bits), ``V``, ``E``,
``L``, ``P`` (lock pending) and ``data[s][w]`` (64 bits). The commit register: ``cm_valid_q``,
``cm_line_q`` (the commits of the previous cycle). The F2 pair register: ``f2_pair``,
``f2_hit2``, ``f2_way2``. For each set: ``ptr[s]`` (``WayW`` bits), the fill pointer.
The F2 register: ``f2_valid``, ``f2_hit``, ``f2_way``, ``f2_line``. Debug response register.

Reset: every ``V``, ``E``, ``L``, ``P`` is 0, every ``ptr`` is 0, ``f2_valid``, ``f2_pair``,
``cm_valid_q`` and ``dbg_valid_o`` are 0. Tags and data are not reset: a line that was never
allocated since reset has an undefined tag and data (unknown in simulation), which only the debug
port can show.

Cycle model
-----------

All combinational outputs of cycle ``t`` are functions of the state at the start of ``t`` and the
inputs of ``t``; all updates happen at the end of ``t`` in the order given.

**F2 decisions** (from the F2 register and the state; every input here is registered, except
``f2_kill_i`` and ``f2_fault_i``, which come from registers of fetch):

* ``s2 = set(f2_line)``; ``in2 = in_itcm(f2_line)``.
* ``hold`` = OR over loops ``i`` of ``hwl_arm_i[i]`` and
  ``hwl_start_i[i][31:3] <= f2_line <= hwl_last_i[i][31:3]`` (unsigned line compares).
* ``use = f2_valid & f2_hit & !f2_kill_i & !f2_fault_i``.
* ``miss = f2_valid & !f2_hit & in2 & !f2_kill_i & !f2_fault_i``.
* Replaceable ways of set ``s2``: ``repl[w] = !V[s2][w] | (E[s2][w] & !L[s2][w] & !P[s2][w])``;
  invalid ways: ``inv[w] = !V[s2][w]``.
* Victim: the first way ``w`` with ``inv[w]`` in the circular order ``ptr[s2], ptr[s2]+1, ...``
  (modulo ``lb_ways``); if there is none, the first way with ``repl[w]`` in the same order.
* ``alloc = miss & (repl != 0)``. A miss with no replaceable way passes through: nothing in the
  buffer changes.
* ``f2_hit_o = f2_valid & f2_hit``; ``f2_rdata_o = data[s2][f2_way]`` (don't-care when
  ``f2_hit_o`` is 0).

**F1 lookup**, for each candidate ``c`` with address ``a = lk_cand_i[c]``:

* tag hit on way ``w``: ``V[set(a)][w]`` and ``tag[set(a)][w] == tag(a)``, and not
  (``alloc`` and ``set(a) == s2`` and ``w`` is the victim): the way that the F2 allocation of this
  cycle overwrites does not hit;
* bypass hit: ``alloc`` and ``a == f2_line``; its way is the victim: the line allocated at the
  end of this cycle hits already (a one-line loop body is fetched from the buffer from its
  second fetch on);
* for a candidate of ``KillCand`` neither the victim exclusion nor the bypass hit is built:
  whenever it is selected ``f2_kill_i`` is 1, so ``alloc`` is 0;
* ``hit[c] = in_itcm(a)`` and (a tag hit on some way, or a bypass hit); ``way[c]`` is the way
  that hit (at most one way can hit).

``lk_hit_o`` = OR over ``c`` of ``lk_sel_i[c] & hit[c]``; the hit way is selected the same way.

**F1 lookup of the second line of a pair**, for each candidate ``c`` with ``b = lk_cand_i[c] + 1``
(the set index incremented, the tag incremented when the set index wraps to 0): tag hit on way
``w`` as above (``V``, tag equality, not the victim way of this cycle's allocation, except for a
``KillCand`` candidate); no bypass hit; on a wrap the equality ``tag[0][w] == tag(a) + 1`` is
computed as ``tag[0][w] - 1 == tag(a)`` (modulo ``2^TagW``), the decrement from registers;
``hit2[c] = in_itcm(b)`` and a tag hit. ``lk_hit2_o = lk_pair_i`` and the OR over ``c`` of
``lk_sel_i[c] & hit2[c]``.
``evt_hit_o = lk_fire_i & lk_hit_o``.

**Updates at the end of cycle t**, in this order (a later item wins over an earlier one on the
same bit):

1. F2 register: if ``lk_fire_i``: ``f2_valid = 1``, ``f2_line = lk_line_i``, ``f2_hit`` =
   ``lk_hit_o``, ``f2_way`` = the hit way, ``f2_pair = lk_pair_i``, ``f2_hit2 = lk_hit2_o``,
   ``f2_way2`` = its way; else ``f2_valid = 0``, ``f2_pair = 0``. ``f2_hit2_o = f2_valid &
   f2_pair & f2_hit2``, ``f2_rdata2_o = data[set(f2_line + 1)][f2_way2]``. The second line of a
   pair takes part in nothing else: fetch reads ``f2_line + 1`` again in the next F1, which
   allocates or uses it.
2. Use: if ``use``, ``E[s2][f2_way] = !hold`` (``V``, ``L``, ``P``, tag and data unchanged).
3. Allocation: if ``alloc``, at the victim ``v`` of set ``s2``: ``tag = tag(f2_line)``,
   ``V = 1``, ``E = !hold``, ``L = 0``, ``P = lock_mode_i``, ``data = f2_wdata_i``;
   ``ptr[s2] = (v + 1) mod lb_ways``.
4. Lock at commit: for each ``k`` with ``cm_valid_q[k]`` and ``in_itcm(cm_line_q[k])`` (an
   instruction fetched from AXI space whose set and tag bits equal those of a buffered line
   locks nothing), the way ``w`` of set ``set(cm_line_q[k])`` with ``V``, ``P`` and
   ``tag == tag(cm_line_q[k])`` (at most one)
   gets ``L = 1``, ``P = 0``, unless it is the victim of this cycle's allocation (item 3; that
   way holds another line from now on; a victim is never pending, so this exclusion only
   keeps the rule local).
5. Release: if no ``hwl_arm_i`` bit is set, every ``E`` becomes 1 (no loop has remaining
   iterations, so no line is held).
6. Pending end: if ``lock_mode_i`` is 0, or ``unlock_all_i`` or ``inval_all_i`` is 1, every ``P``
   becomes 0 (after item 4: a commit registered in the last cycle of lock mode still locks).
7. ``unlock_all_i``: every ``L`` becomes 0 (also that of a line allocated in this cycle).
8. ``inval_all_i``: every ``V`` becomes 0 (also that of a line allocated in this cycle). Tags,
   data, ``E``, ``L`` and the fill pointers are kept.
9. Commit register: ``cm_valid_q = cm_valid_i``, ``cm_line_q = cm_line_i``.
10. Debug: if ``dbg_req_i``, the response register takes the line ``(dbg_set_i, dbg_way_i)`` as
    it was during cycle ``t`` (before items 2 to 6); ``dbg_valid_o`` is ``dbg_req_i`` of cycle
    ``t``.

Consequences the rules are written for:

* A lookup that hits in cycle ``t`` delivers its data in ``t+1`` even if ``inval_all_i`` clears
  the line at the end of ``t``: invalidation never clears data, and no allocation can overwrite
  the way before it is read (the way of the F2 allocation in ``t`` never hits, and an F2 line
  that hit does not allocate).
* A line is never held twice: a line that misses in F1 is in no way of its set and is not the
  line allocated by F2 in that cycle.
* ``E`` is 0 only for lines whose last use was held, so releasing needs no per-line record.
* The buffer state never changes fetch's cycles: ``lk_hit_o`` changes only whether the ITCM
  array is read; fetch fires, and F2 writes the queue, in the same cycles with or without a hit.

Executed bit and hardware loops
-------------------------------

A line is *used* when it reaches the fetch queue from the buffer (item 2) or is allocated (item 3);
the second line of a fetch pair is neither (its next fetch is). ``hold`` says that the line lies
inside a hardware loop that, as fetch sees it, will pass its end again (``hwl_arm_i``: the
fetch-side count is above 1). For nested loops this is the OR over both loops, so a line of an inner
body stays held by the outer loop during the inner loop's last pass. A held use clears ``E`` (also
for a line that was executed before: a body that was already in the buffer when its loop started
becomes protected in its second iteration); the use in the last pass sets ``E``. When no loop is
armed every ``E`` is set (item 4), which also releases body lines that the last pass did not fetch.
The fill pointer makes replacement FIFO-like within a set, so a body of up to ``lb_lines``
contiguous lines, allocated during its first iteration, is not evicted by its own later lines.

Lock mode, unlock, invalidate
-----------------------------

A line is locked only if the program executes it. ``lock_mode_i`` is sampled at the allocation: a
line allocated while it is 1 becomes lock-pending (``P = 1``, ``L`` still 0); a line that hits while
lock mode is on keeps its ``L`` and ``P`` (a line already in the buffer when lock mode starts is not
locked, as without the pending state). A pending line gets ``L = 1`` (and ``P = 0``) in the cycle
after an instruction whose first parcel lies in it commits at W; from then on it is never replaced
until ``unlock_all_i``. Every ``P`` is cleared while lock mode is off and by unlock all and
invalidate all, so a line fetched only on a wrong path (the fall-through of a mispredicted taken
branch, lines fetched ahead of a trap) is never locked, and a pending line whose instructions commit
after lock mode ended is not locked. A 32-bit instruction that starts at the last halfword of a line
locks the line of its first parcel; the next line is locked by its own instructions (or stays
unlocked).

A pending line is not replaceable (``repl`` above): while lock mode is on, a line is replaceable
when invalid, or executed, unlocked and not pending. Fetch runs a few cycles ahead of commit, so
without this a line of the locking pass could be evicted by a later line of the same set (fetched
ahead, or on a wrong path) before its own instruction commits, and a loop run once in lock mode
would not have all its lines locked. A line fetched only on a wrong path therefore holds its way
until lock mode ends (as a locked line would), and is then an ordinary unlocked line: the
allocations made while lock mode is on are those of a buffer whose every line allocated in lock mode
is locked at its allocation, and at the end of lock mode exactly the allocated lines holding a
committed instruction keep ``L``. When every way of a set is locked, pending or held, lines of that
set pass through. All of ``P``'s inputs (allocations, commits, lock mode) are functions of the
program, so locking is as deterministic as the rest of the buffer, and it changes a cycle count no
more than a hit does (Summary). The debug read port shows ``L`` (not ``P``). Software that locks a
while-loop writes ``odlbctl`` with invalidate all and lock mode together (``0b101``), runs the loop
once, and clears lock mode; lines already in the buffer when lock mode starts, those fetched after a
separate invalidate or unlock included, stay unlocked. ``od_hwloop`` refetches after every ``LBCTL``
and ``odlbctl`` write, so the mode applies from the next instruction on.

Debug read port
---------------

``dbg_req_i`` reads one line per cycle, any cycle, with no effect on any state (no ``E`` update,
no fill-pointer change, no interference with lookups or allocations). The response appears in
the next cycle and holds until the next response. ``dbg_line_o = {itcm_base[31:ItcmW], tag, set}``
is the line address of the stored line; it and ``dbg_data_o`` are only meaningful with
``dbg_v_o`` (or for a line that was invalidated after an allocation).

Microarchitecture
-----------------

Tags, ``V``, ``E``, ``L`` and the fill pointers are flops. The data array is ``lb_lines`` x 64
flops (2,048 bits in npu-control, 512 in sensor-hub) written through one ``od_clk_gate`` that is
open only in cycles with an allocation (``test_en_i`` opens it for scan), so the array has no
clock activity while a loop runs from the buffer; each line has its own write enable. Flops
rather than ``od_ram_1r1w``, for three reasons: arrays of at most 4,096 bits stay in flops in
every build of the RAM wrapper anyway; the read must happen in F2 from the registered
``(set, way)`` of the F1 hit, so that a line allocated at the end of one F2 is readable in the
next F2 (the one-line loop body of the bypass hit) without a 64-bit forwarding path, which a
synchronous-read RAM read in F1 would need; and the debug port is a second read multiplexer
that never competes with fetch. ``f2_rdata_o`` is an ``lb_lines``:1 multiplexer (5 levels for 32
lines) from the registered select, which arrives before the ITCM macro's clock-to-output.

Timing of ``lk_hit_o`` (the ITCM chip-enable path). The lookup does not wait for the F1 address
multiplexer of fetch: each candidate of ``lk_cand_i`` is a register (or a registered-select mux
of registers), so per candidate the set multiplexer (``Sets``:1 over ``lb_ways`` tags and ``V``
bits, 3 levels), the ``TagW``-bit equality (10 bits: 3 levels), the ``in_itcm`` compare of the
upper address bits with a constant, the bypass compare with ``f2_line`` and the victim mask
(both from F2 registers) all run in parallel with fetch's priority logic that produces
``lk_sel_i``. The select then enters only the final AND-OR (2 levels) and an OR over the ways.
The path from the latest select bit to ``lk_hit_o`` is about 3 gate levels, and the hit is
ready about 12 levels after the clock edge, leaving the rest of the cycle for fetch's request
gate and the TCM arbiter's bank enable. ``alloc`` and the victim come from F2 registers (about 8
levels) and are ready before the candidate compares finish. Everything else (victim, updates,
hold compares, debug) starts from registers and ends in registers.

The second-line lookup of a pair runs beside it per candidate: the incremented set index (a
``IdxW``-bit increment) selects the set, ``tag(a)`` is compared with the set's tags, or, when the
set index wraps, with the tags of set 0 minus one (``lb_ways`` decrements of registers), so no
adder follows the candidate address and ``lk_hit2_o`` is ready about as early as ``lk_hit_o``;
it gates only the read of the other bank. A candidate that comes from a port of the unit that
holds the buffer (``od_core_fe``'s redirect ports) has neither the bypass compare nor the victim
mask in its cone (``KillCand``). The commit lookup (item 4) starts
from the commit register and ends in the ``L``/``P`` flops.

Area (npu-control): 2,048 data flops, 32 x (10 + 3) tag and state flops, 8 x 2 pointer flops,
about 100 F2 and debug-response flops; ``NumLookup`` x (set multiplexer, 4 tag compares, a
29-bit bypass compare).

Measured (``make -f syn/syn.mk synth-unit UNIT=od_loop_buffer``, ORFS synthesis, slow corner,
ports timed as registered): npu-control 22,421 cells, worst slack 636 ps (F2 line register
through the allocation decision into the clock-gate enable); ``lk_hit_o`` arrives about
0.76 ns after the clock edge (register-to-output slack 1,664 ps from the F2 line through the
bypass and victim masks, 1,744 ps from ``lk_cand_i``), which leaves about 1.7 ns of the cycle
for fetch's request gate, the TCM arbiter and the macro's enable setup. sensor-hub 6,023 cells,
worst slack 744 ps.

Assertions (``ifndef SYNTHESIS``): ``lk_sel_i`` one-hot or zero; the selected candidate equals
``lk_line_i``; a ``KillCand`` candidate is selected only with ``f2_kill_i``; at most one way hits per candidate; a hit implies an ITCM line; allocation never
in a cycle whose F2 line hit; the victim is replaceable; no X on the control inputs.

Interface notes for od_fetch and od_core
----------------------------------------

* ``lk_cand_i``/``lk_sel_i``: fetch gives every registered F1 source that can hit (trap
  redirect, handler redirect of an interrupt vector read, mispredict redirect, refetch, loop
  start, predicted target, held/sequential) with the one-hot select it already computes; the
  boot address needs none (the buffer is empty after reset). The trap and mispredict redirects
  are ``KillCand``: each empties F2 (``f2_kill_i``) in the cycle it is the F1 address. ``lk_line_i`` is ``f1_addr[31:3]``;
  ``lk_fire_i`` is fetch's ``f1_fire``.
* ``f2_kill_i`` is fetch's ``kill_f2``, and 1 while F2 holds an interrupt vector line: that line
  is neither allocated nor used (its executed bit is not touched); a hit on it still delivers the
  data, from which fetch selects the vector word. ``f2_fault_i`` is 0: PMP is checked on every
  fetch's address, hit or not (doc/pmp.rst), and fault lines never come from the ITCM.
  ``f2_wdata_i`` is ``itcm_rsp_i.rdata``.
* Fetch writes ``f2_rdata_o`` to the queue instead of the ITCM data when ``f2_hit_o``.
* For determinism neither the ITCM arbitration nor the bank controller may see the hit: the
  arbiter decides with the fetch request as if it read and presents it to the bank as a read,
  and only the bank's RAM enable is gated with the hit (doc/tcm.rst, Requesters and priority),
  so a hit cycle is neither given to the store-buffer drain, the AXI slave or debug, nor used by
  the bank to write a read-modify-write's merged word or a held word.

Verification
------------

The loop buffer's own testbench (``dv/unit/loop_buffer``, ``make unit-test``, verdict in
``build/unit/loop_buffer.verdict``) checks the unit against a cycle model of this page, with
directed scenarios worked out by hand and random and program-shaped streams, in both
configurations; every line that reaches the fetch queue commits in the same cycle, so the lock
at commit is exercised, and the pair inputs are tied off (pairs are exercised at the top level).
On 2026-12-19 its 32 seeds passed on the RTL with lock at commit and non-replaceable pending
lines. Lint (Verilator ``-Wall``, slang) and the Yosys elaboration check are clean in both
configurations.

Top-level tests (od_core integration, ``make test``; figures of 2026-12-19 with lock at commit and
line pairs): ``loop_lb`` (both configurations) measures with ``mhpmcounter3`` (ITCM reads) and
``mhpmcounter4`` (hits): a four-line hardware-loop body run 66 times instead of 2 after an
invalidate costs 0 more ITCM reads and gives 256 more hits; a while-loop whose every pass calls a
64-line routine costs 507 (npu-control) or 506 (sensor-hub) ITCM reads per 8 passes with its lines
locked and 528 without (the two while-loop lines are evicted by the routine each pass); unlock all
brings it back to 525 or 524. ``loop_fir`` (npu-control) reads no ITCM line in its output loop after
the first pass. ``dbg_lb_lock`` (both configurations) checks that every locked line holds a
committed instruction after mispredicted transfers whose wrong paths are whole lines. ``dbg_lb_irq_lock``
(both configurations) takes interrupts during a loop's locking pass with a load from AXI space,
in the line of the handler's first instruction, waiting in the entry's drain, and checks
through the debug port that no line of the vector word or of the handler's first instructions
is locked. ``lb_store_timing`` (both configurations) times subroutines of stores into the ITCM
and the X/Y DTCM (full-word and sub-word, with and without loads after them) with ``mcycle``
cold, warm and partly evicted, and requires one count in every buffer state. od_core drives
``inval_all_i`` with od_hwloop's ``lb_inval_all_o``, a committing FENCE.I (the buffer would
otherwise keep instructions that a store replaced in the ITCM), and, one cycle after its grant,
every ITCM write of the debug port or of the AXI slave (``od_dsp_top``): a loader that writes
the program through the slave while the core is halted (or runs elsewhere) needs no FENCE.I, and
a slave write into the ITCM while a loop runs from the buffer costs refills, not cycles, since a
miss costs no cycle (locked lines are invalidated too and are locked again only by lock mode);
``ecc_boot`` loads its image through the slave after the initialization engines and resumes a
core whose boot line was fetched before the load; ``loop_lb``
rewrites an instruction of a buffered loop body, executes FENCE.I and checks that the new
instruction runs (on npu-control it fails without the FENCE.I invalidation).
