Hardware-loop unit
==================

This page is the specification and microarchitecture of ``od_hwloop`` (``rtl/hwloop``; the file
list is ``rtl/hwloop/hwloop.f``): the two nested zero-overhead loops of the instruction-set page
(``LPSETUP``, ``LPSETUPI``, loop semantics, ``LBCTL``), the loop CSRs ``lp0start`` to ``lp1cnt``
and ``odlbctl`` of the registers page, the fetch-side state that lets fetch take the back edge
with no bubble, and the commit-side state that decrements the counts. The loop handling follows
the zero-overhead loops of the thesis "Scalable DSP Core Architecture Addressing Compiler
Requirements" (its sections on hardware loops and on loop handling in the align unit). The
fetch unit that takes the back edges is the fetch page; the loop buffer that keeps loop bodies
is the loop-buffer page.

Summary
-------

* Architectural state per loop ``i`` (0, 1): ``start``, ``end`` (exclusive), ``count``, written at
  commit only (``LPSETUP``/``LPSETUPI``, CSR writes, loop-end decrements).
* Fetch-side state: per loop a fetch-side copy of ``start``, ``last = end - 2`` and ``count``
  (``fstart``, ``flast``, ``fcount``), and the number of back edges fetch has taken that have not
  left W (``infl``); fetch sees ``arm = (fcount - infl > 1)``, ``fstart`` and ``flast``, all
  registered. Fetch compares the F1 line with ``flast`` (one equality per loop) and takes the back
  edge from F2 with no bubble.
* Loop setup is speculative on the fetch side: ``LPSETUP``/``LPSETUPI`` writes the fetch-side copy
  of its loop when it leaves E1, so that fetch takes the first back edge of the new loop without a
  refetch. It issues without a partner but does not serialize. Its cost is its issue slot when the
  end of its body is at least five fetch lines past it, and three cycles otherwise or for a count
  of zero (section *Loop setup*). The architectural registers still change at commit.
* Commit side (W): the loop-end check of the instruction-set page for both instructions of the
  bundle, in age order; the count decrements there.
* Any difference between what fetch did and what the architecture says (a missed back edge, a
  back edge that should not have been taken) is corrected by a refetch from W
  (``cm_redirect_o``); so is every change of loop or loop-buffer state made by a serializing
  instruction (loop CSR write, ``LBCTL``, ``odlbctl`` write), after which fetch restarts with
  consistent state.
* On every redirect the fetch-side state is rebuilt from the committed state, a loop setup still
  in flight in E2, and the back edges still in flight in E2 and W.
* Owner of ``odlbctl``: lock mode, unlock all and invalidate all for the loop buffer.

Ports
-----

Parameters: ``Cfg`` (``od_pkg::od_cfg_t``; checked with ``od_cfg_check``) and the type parameters
``csr_rd_req_t`` (default ``od_pkg::od_csr_rd_req_t``), ``csr_rd_rsp_t`` (``od_csr_rd_rsp_t``),
``csr_wr_t`` (``od_csr_wr_t``), ``redirect_t`` (``od_redirect_t``). "Age order" means index 0 is
the older instruction of the stage (the ``older`` flag of ``od_core``), index 1 the younger.

======================  ====  =========================  ==========================================
port                    dir   type                       meaning
======================  ====  =========================  ==========================================
``clk_i``               in    ``logic``                  core clock
``rst_ni``              in    ``logic``                  asynchronous reset, active low
*fetch side (to od_fetch and od_loop_buffer; registers)*
---------------------------------------------------------------------------------------------------
``hwl_arm_o``           out   ``logic [1:0]``            the next arrival of fetch at the end of
                                                         loop ``i`` takes the back edge
``hwl_start_o``         out   ``logic [1:0][31:1]``      loop start
``hwl_last_o``          out   ``logic [1:0][31:1]``      last parcel of the body, ``end - 2``
*from od_fetch*
``hwl_edge_i``          in    ``logic [1:0]``            F2 takes the back edge of loop ``i`` for
                                                         a line it keeps (at most one bit)
``hwl_undo_i``          in    ``logic [1:0]``            fetch's refetch in this cycle discards
                                                         the back edge of loop ``i`` that the
                                                         inconsistent line took last cycle
*E1 loop setup (from od_core_ex)*
---------------------------------------------------------------------------------------------------
``e1_lp_wr_i``          in    ``logic``                  an ``LPSETUP``/``LPSETUPI`` that is not
                                                         predicated off leaves E1 this cycle (E1
                                                         not held, not discarded)
``e1_lp_lid_i``         in    ``logic``                  its loop (``[7]``)
``e1_lp_start_i``       in    ``word_t``                 its start, ``pc + 4``
``e1_lp_last_i``        in    ``word_t``                 its last parcel (``pc + offset - 2``,
                                                         an adder of its own in E1)
``e1_lp_count_i``       in    ``word_t``                 its count (forwarded ``x[rs1]`` or the
                                                         immediate)
*E2 loop setup (from od_core)*
---------------------------------------------------------------------------------------------------
``e2_lp_valid_i``       in    ``logic``                  E2 holds an ``LPSETUP``/``LPSETUPI`` that
                                                         is not predicated off
``e2_lp_lid_i``         in    ``logic``                  its loop
``e2_flush_i``          in    ``logic``                  E2 is discarded this cycle
*rebuild (from od_core)*
---------------------------------------------------------------------------------------------------
``rb_valid_i``          in    ``logic``                  a redirect reaches F1 this cycle
                                                         (``redirect_trap.valid`` or
                                                         ``redirect_br.valid``)
``rb_vector_i``         in    ``logic``                  ... and it is ``REDIR_VECTOR``: disarm
                                                         (interrupt entry, below)
``rb_marks_i``          in    ``logic [3:0][1:0]``       loop marks of the surviving in-flight
                                                         instructions: E2 older, E2 younger,
                                                         W older, W younger (below)
*E2 (from od_core, age order)*
---------------------------------------------------------------------------------------------------
``e2_end_pc_i``         in    ``word_t [1:0]``           ``pc + length`` of the E2 instructions
``w_load_i``            in    ``logic``                  the E2/W register loads this cycle
*W (from od_core, age order)*
---------------------------------------------------------------------------------------------------
``w_commit_i``          in    ``logic [1:0]``            the instruction leaves W committed or
                                                         predicated off this cycle
``w_taken_i``           in    ``logic [1:0]``            it is a taken control transfer (taken
                                                         branch or jump, MRET)
``w_mark_i``            in    ``logic [1:0][1:0]``       its ``loop_end`` mark (L1, L0) from fetch
``w_lp_valid_i``        in    ``logic``                  the older W instruction is an
                                                         ``LPSETUP``/``LPSETUPI`` that commits and
                                                         is not predicated off
``w_lp_lid_i``          in    ``logic``                  its loop (``[7]``)
``w_lp_end_i``          in    ``word_t``                 its ``end`` (``pc + offset``)
``w_lp_count_i``        in    ``word_t``                 its count (``x[rs1]`` or the immediate)
``w_lbctl_valid_i``     in    ``logic``                  the older W instruction is an ``LBCTL``
                                                         that commits and is not predicated off
``w_lbctl_op_i``        in    ``logic [1:0]``            its operation (``[21:20]``)
*CSR bus*
``csr_rd_req_i``        in    ``csr_rd_req_t``           read in E1
``csr_rd_rsp_o``        out   ``csr_rd_rsp_t``           ``hit`` and ``rdata`` (combinational)
``csr_wr_i``            in    ``csr_wr_t``               write at W
*commit results (to od_core and od_trap, combinational from W)*
---------------------------------------------------------------------------------------------------
``cm_edge_o``           out   ``logic [1:0]``            the instruction takes a back edge
``cm_next_pc_o``        out   ``word_t [1:0]``           its architectural next PC unless it is a
                                                         taken control transfer
``cm_kill_young_o``     out   ``logic``                  the older instruction refetches: the
                                                         younger must not leave W
``cm_redirect_o``       out   ``redirect_t``             refetch request (``REDIR_LOOP``)
*loop-buffer control (to od_loop_buffer)*
---------------------------------------------------------------------------------------------------
``lb_lock_mode_o``      out   ``logic``                  ``odlbctl[0]`` (register)
``lb_unlock_all_o``     out   ``logic``                  clear every lock bit this cycle
``lb_inval_all_o``      out   ``logic``                  invalidate every line this cycle
*shadow stack (od_trap, through od_core)*
---------------------------------------------------------------------------------------------------
``ss_start_o``          out   ``word_t [1:0]``           ``{start, 0}`` of both loops (register)
``ss_end_o``            out   ``word_t [1:0]``           ``{end, 0}`` (register)
``ss_count_o``          out   ``word_t [1:0]``           ``count`` (register)
``ss_lock_o``           out   ``logic``                  ``lock`` (register)
``ss_restore_i``        in    ``logic``                  load the four values below at the end
                                                         of this cycle (interrupt return)
``ss_start_i``          in    ``word_t [1:0]``           saved starts
``ss_end_i``            in    ``word_t [1:0]``           saved ends
``ss_count_i``          in    ``word_t [1:0]``           saved counts
``ss_lock_i``           in    ``logic``                  saved lock mode
``ss_clear_i``          in    ``logic``                  both counts and the lock mode to 0 at the
                                                         end of this cycle (entry, tail chain)
======================  ====  =========================  ==========================================

``w_commit_i[1]`` may depend on ``cm_kill_young_o`` but not on ``cm_redirect_o`` (which depends
on ``w_commit_i[1]``). A ``csr_wr_i`` write is the commit of the older W instruction.

Architectural state and CSRs
----------------------------

==================  ========================  ==============================================
register            reset                     written by
==================  ========================  ==============================================
``start[i][31:1]``  0                         ``LPSETUP`` (``pc + 4``), CSR
``end[i][31:1]``    0                         ``LPSETUP``, CSR
``last[i][31:1]``   all ones (``end - 2``)    with ``end``
``count[i]``        0 (inactive)              ``LPSETUP``, CSR, loop-end decrement
``lock``            0                         ``LBCTL`` 00/01, ``odlbctl[0]``
==================  ========================  ==============================================

CSR numbers (``od_isa_pkg``): ``lp0start`` 0x802, ``lp0end`` 0x803, ``lp0cnt`` 0x804, ``lp1start``
0x805, ``lp1end`` 0x806, ``lp1cnt`` 0x807, ``odlbctl`` 0x809. ``csr_rd_rsp_o.hit`` is
``csr_rd_req_i.re`` and one of these numbers; ``rdata`` is ``{start, 0}``, ``{end, 0}``,
``count``, or ``{29'b0, 0, 0, lock}``. A write of a start or end stores ``wdata[31:1]``; of a
count, ``wdata``; of ``odlbctl``, ``lock = wdata[0]``, and ``wdata[1]`` unlocks all lines,
``wdata[2]`` invalidates all lines (both read 0). ``LBCTL`` operations: 00 lock off, 01 lock on,
10 unlock all, 11 invalidate all. ``lb_unlock_all_o`` and ``lb_inval_all_o`` are combinational
from the W inputs, so the loop buffer applies them at the end of the commit cycle.

``LPSETUP``/``LPSETUPI`` of loop ``l`` at its commit: ``start = pc + 4`` (which is
``e2_end_pc_i[0]`` of the instruction, registered into W with it), ``end = w_lp_end_i``,
``count = w_lp_count_i``. The fetch-side copy of loop ``l`` was already written when the
instruction left E1 (section *Loop setup*).

Commit-side loop-end check
--------------------------

Per W instruction ``j`` (0 older, then 1) and loop ``i``, following the loop semantics of the
instruction-set page:

* ``match[j][i]``: ``pc + length == end[i]``. It is computed in E2 from ``e2_end_pc_i[j]`` and the
  current ``end`` and registered with ``w_load_i``, so W only uses registered flags. This is
  exact because the ``end`` used is the one after this cycle's writes (``end_d``): an
  ``LPSETUP`` that commits in W while its successor moves from E2 to W gives the successor the new
  end, and a successor that stays in E2 compares with it in a later cycle.
* Own writes of the older instruction: a CSR write of ``lpXend`` replaces ``match[0][X]`` by
  ``pc + length == wdata`` (compared in W; this only happens for a CSR instruction, alone in W);
  a write of ``lpXcount`` replaces the count the check uses by ``wdata``; a write of
  ``lpXstart`` replaces the start that a back edge goes to. An ``LPSETUP`` of loop ``l`` cannot
  end its own new body (``end > pc + 4``), so ``match[0][l]`` is 0 for it.
* ``elig[j]``: committed or predicated off (``w_commit_i``), and not a taken control transfer
  (``w_taken_i``, or an ``LPSETUP`` with count zero).
* Loop 0: ``reach[j][0] = elig[j] & count0 != 0 & match[j][0]``; back edge when also
  ``count0 > 1``. Loop 1 is checked only if loop 0 took no back edge:
  ``reach[j][1] = elig[j] & count1 != 0 & match[j][1] & !edge[j][0]``, back edge when
  ``count1 > 1``. Every ``reach`` decrements its count by one (to 0 on the last pass). For the
  younger instruction the counts are those after the older one's decrement; the flags
  ``count != 0``, ``> 1``, ``> 2`` are decoded from the count register, so no adder precedes the
  decision. They are decoded for each source of the count on its own (the committing loop
  setup's count, the CSR write data, the count register) and selected like the count, so the CSR
  address decode of the W write meets them after their 32-bit reductions.
* ``cm_edge_o[j]`` = a back edge of either loop. ``cm_next_pc_o[j]``: the start of that loop
  after a back edge; ``end`` after an ``LPSETUP`` with count zero (the skip); else
  ``pc + length``.
* Mismatch: ``elig[j]`` and the back-edge vector ``{edge[j][1], edge[j][0]}`` differs from
  ``w_mark_i[j]``. Fetch then followed a wrong path after ``j`` (a missed or a wrong back edge),
  and ``j`` refetches ``cm_next_pc_o[j]``.
* State change: the older instruction is an ``LBCTL`` or writes a loop CSR or ``odlbctl`` (all
  serializing): it refetches ``cm_next_pc_o[0]``. An ``LPSETUP`` does not refetch: its body
  start, or its end for a count of zero, was fetched after the E1 redirect or in sequence
  (section *Loop setup*).

``cm_kill_young_o`` = the older instruction refetches. ``cm_redirect_o`` is valid when the older
refetches (pc ``cm_next_pc_o[0]``) or, otherwise, the younger refetches (pc
``cm_next_pc_o[1]``); cause ``REDIR_LOOP``. od_core hands it to ``od_trap`` as a refetch: the
instruction commits, everything younger is flushed, and the registered redirect reaches F1 in
the next cycle.

A taken control transfer with a mark is not a mismatch: the branch unit already compared its
target with the predicted one (the loop start) in E1 and redirected if they differ. A trapping
instruction is not checked: the trap redirects.

Fetch-side state
----------------

Per loop ``i``: ``fstart[i]``, ``flast[i]``, ``fcount[i]`` (the fetch-side copy of ``start``,
``last`` and ``count``), ``infl[i]`` (4 bits) the back edges of loop ``i`` taken by fetch whose
instructions have not yet left W, and ``arm[i]``. ``hwl_start_o = fstart``, ``hwl_last_o =
flast``, ``hwl_arm_o = arm``, all registers. Fetch's remaining count is ``fcount - infl``: the
back edge at the next arrival is taken when it is above 1, i.e.
``arm[i] = fcount[i] > infl[i] + 1``. ``infl`` counts every back edge in flight, also those that
fetch took for the loop instance before a setup that has left E1 and not yet committed (marks on
the setup itself, or on an older instruction still in E2): ``arm`` is then pessimistic until they
have left W, never optimistic. Such marks exist only when the setup is the first or the last
instruction of an old body of its own loop; the cost is at most a W refetch (a missed back
edge).

``pend[i] = e2_lp_valid_i & (e2_lp_lid_i == i) & !e2_flush_i``: a loop setup of loop ``i``
that has written the fetch-side copy is in E2 and survives (when a W refetch or trap discards
it, the copy returns to the committed state in that cycle, so that the F1 compare of the
redirect's first cycle already uses it). Each cycle, in this order (``rb_valid_i`` and
``e1_lp_wr_i`` never come together: a redirect discards the bundle issuing from D, so a setup
reaching E1 leaves E1 at the earliest one cycle after the redirect):

* the copy: if ``e1_lp_wr_i`` for loop ``i``, ``fstart = e1_lp_start_i``,
  ``flast = e1_lp_last_i``, ``fcount = e1_lp_count_i``; else if ``pend[i]``, it is kept (the
  architectural registers still hold the old instance, which the older instructions in W see);
  else it is the architectural next state (``start_d``, ``end_d - 2``, ``cnt_d``: committed
  state after this cycle's commits, CSR writes, restore or clear);
* ``infl``: on ``rb_valid_i``, the number of ``rb_marks_i`` entries with bit ``i`` set (back
  edges of instructions that will still commit; everything younger is discarded by the
  redirect); else ``infl[i] + hwl_edge_i[i] - hwl_undo_i[i]`` minus the number of W instructions
  with mark bit ``i`` that leave W (``w_commit_i``); a loop setup does not change it;
* a write of ``lp{i}cnt``, a restore or a clear sets ``infl[i] = 0`` (the refetch or redirect
  that follows rebuilds it as well);
* ``arm[i]`` is computed from ``fcount`` and ``infl`` after these updates, and is 0 in the cycle
  after an ``e1_lp_wr_i`` of loop ``i``: the F2 line of that cycle was compared in F1 with
  the old ``flast``, and must not meet the new ``arm``.

``hwl_start_o`` and ``hwl_last_o`` change at a loop setup leaving E1, at the commit of a CSR
write (followed by a refetch in the next cycle, whose F2 line is killed) and at a rebuild that
differs from the copy (a setup discarded in E1 or E2), so fetch never combines an F1 end match
against one ``flast`` with an ``arm`` computed for another: the setup masks ``arm`` for one
cycle, and the other two come with a redirect that kills the F2 line of the cycle after.

``rb_marks_i`` (od_core): at a redirect, bit ``i`` of a position is set when the stage holds a
valid instruction with mark ``i`` that is not discarded in this cycle and does not leave W in
this cycle. Marks of taken control transfers count too: every mark is subtracted again when its
instruction leaves W, so ``fcount - infl`` stays the count fetch works with minus the back edges
fetch has taken beyond it. After an E1 mispredict these are the E2 instructions (the branch and
its older partner); after the E1 redirect of a loop setup the setup itself is in E2 (``pend``);
after a refetch or trap from W the pipeline behind is empty and all marks are 0. A W refetch in
the same cycle as the redirect may still discard E2; the rebuild of the next cycle corrects
``infl``.

Invariants: the number of back edges fetch will still take is ``fcount - infl - 1`` when that is
not negative; in flight there are at most 11 marked instructions (four queue lines, two
instructions each in E1, E2 and W, one F2 line), within the 4-bit counter. When fetch and the
architecture disagree (code that jumps to the loop start with a taken branch at the end, a BTB
prediction past the end, a refetch that drops AXI lines with back edges, the cases listed at the
end of *Loop setup*), the first committed instruction where they differ refetches and the rebuild
makes them agree again; the cost is a refetch, never a wrong result.

Loop setup
----------

Issue. ``LPSETUP`` and ``LPSETUPI`` go to slot 0 and issue without a partner: the older instruction
of a bundle that holds a setup as the younger issues alone, and a setup as the older issues alone;
the instruction after it may issue in the next cycle (as the older of its bundle). They do not
serialize: they do not wait for older instructions to leave E1, E2 and W, and younger ones do not
wait for them. They read ``x[rs1]`` with the normal forwarding and interlocks (a count loaded or
extracted by the bundle before stalls one cycle, as for any consumer). Issuing without a partner
costs at most one issue slot; it keeps every stage that holds a setup free of other instructions, so
in E1, E2 and W every other instruction is wholly older or younger than it, which the fetch-side
rule above (``pend``) and the E1 redirect rely on, and the redirect never discards a partner that
issued with the setup.

E1. When the setup leaves E1 (the cycle a branch there would resolve: E1 not held, not
discarded, predicate true), ``od_core_ex`` gives od_hwloop its loop, start, end and count
(``e1_lp_*``), which write the fetch-side copy at the end of the cycle (section *Fetch-side
state*), and decides an E1 redirect of its own, registered like a mispredict redirect
(``redirect_br``, cause ``REDIR_LOOP``, no predictor update, not counted as a mispredict), which
discards the bundle issuing from D:

* count zero: redirect to ``end`` (the skip);
* else, the body is *close* and fetch did not mark the setup with a back edge: redirect to
  ``start = pc + 4``;
* else (the body is *far*): no redirect.

Distance rule. With ``offset = end - pc`` (the encoded offset), the body is far when the last
parcel of the body, at ``end - 2``, lies at least five fetch lines after the line that holds the
setup:

  ``(end - 2)[31:3] - pc[31:3] >= 5``, computed as ``{pc[2:1], 0} + offset >= 42``

so every offset of 42 bytes or more is far (a body of at least 38 bytes after the 4-byte setup),
every offset below 36 is close, and an offset of 36 to 40 is far when the setup sits far enough
into its line (``pc[2:1]``: offset 36 needs 3, 38 needs 2, 40 needs 1 or more). Why five: fetch
starts a line in F1 only when the queue lines, the F2 line and the live AXI lines leave room
(at most four lines from the oldest unissued one). While the setup is in E1, the oldest unissued
instruction is at most in the line after the setup's line, so the newest F1 line is at most four
lines past it; the first F1 line compared with the new ``flast`` comes in the cycle after the
setup leaves E1, so a last parcel five lines away is always compared with it (for ITCM and AXI
lines alike: both take the F2 decision one cycle after their F1 compare). A close body may
have been fetched without the new back edge; the redirect refetches it with the new copy in
place. An E1 hold does not change the bound (D issues nothing while E1 is held).

Cost, counted in issue cycles from the cycle ``t`` the setup issues (the instruction after it
issues at ``t + 1`` at the earliest, as after any instruction that issues alone); all figures
hold for ``LPSETUP`` and ``LPSETUPI`` alike, for loop 0 and loop 1, and for an inner loop set up
inside the body of the outer one:

======================================  ==========================================================
case                                    cost beyond the setup's issue slot
======================================  ==========================================================
count != 0, body far                    0: ``start`` issues at ``t + 1`` at the earliest
count != 0, body close                  3 cycles: ``start`` issues at ``t + 4`` (the mispredict
                                        penalty: redirect in the cycle after issue, then F1, F2)
count 0 (``x[rs1] = 0`` or immediate    3 cycles: the instruction at ``end`` issues at ``t + 4``,
0), far or close                        whatever the distance
inner setup inside the outer body       the same three rows; the outer loop's back edges, counts
                                        and ``infl`` are not touched by the inner setup
======================================  ==========================================================

These add to the setup's issue slot and to the normal interlocks of its count operand; the
first back edge of the new loop and every later one cost no cycle, as for every other back edge
(the loop-buffer rules are those of the loop-buffer page). An E1 hold delays the setup's E1 exit
and everything behind it by the same number of cycles.

Cases that cost a W refetch instead (a rule of the program, not of the fetch timing; never a
wrong result):

* a setup that fetch marked with a back edge (it is the last instruction of the other loop's
  body, or of the old instance of its own loop) takes no close redirect: its successor is that
  loop's start, not its own body. If the architecture takes that back edge, the new body is
  entered later, and a close new end already fetched without the back edge is refetched at its
  first commit; if it does not (a setup never ends its own loop's body, and the other loop may
  have no iteration left), the setup's commit refetches ``pc + 4``. Count zero still redirects
  to ``end``;
* a far body that fetch does not read in sequence: a control transfer that fetch predicts taken
  (a forward jump, a call) between the setup and the body's end can bring fetch to the end line
  within the five lines read before the setup leaves E1; that first end then has no back edge
  and its commit refetches ``start`` (the distance rule counts addresses, not the lines fetch
  actually reads, so that it is a rule of the program text);
* a loop left by a taken branch with iterations remaining keeps fetch armed for that loop until a
  redirect or a new setup of it rebuilds the copy; lines fetched before the setup leaves E1 may
  take that old back edge, which the commit side refetches; the same holds when the old and the
  new loop share an end address and fetch took the old loop's back edge there.

Interrupts, debug and exceptions between setup and body: the setup's architectural effect is at
its commit. An interrupt taken while the setup is in D or E1 discards it (it is
replayed after the return, and the vector rebuild disarms fetch); taken while it is in E2 or W,
it commits before the push, so the shadow stack saves the new loop. A trap or debug halt at an
older instruction discards it with everything younger, and the rebuild of that redirect restores
the copy from the committed state. A single step of a setup commits it, halts, and the resume
redirect rebuilds the copy from the committed state.

Interrupts, exceptions, debug
-----------------------------

The next PC after an instruction ``j`` that takes a back edge is the loop start: ``od_core`` uses
``cm_next_pc_o[j]`` for the retire record, for the refetch PC of any W refetch of ``j``
(``FENCE.I``, a stale BTB prediction) and as ``mepc`` when an interrupt or debug halt is taken
after ``j``. An instruction that traps does not decrement. A single step across a loop end
takes the back edge and decrements once, because the decrement is part of the commit.

Shadow stack (interrupt entry and return, trap page):

* ``ss_*_o`` are the committed registers. ``od_trap`` pushes them in the push cycle ``p``, after
  the last instruction before the interrupt point has left W, so they contain its decrement.
* ``ss_clear_i`` (cycle ``p`` of an entry, the W cycle of a chaining MRET) and ``ss_restore_i``
  (the W cycle of a popping MRET) come in cycles in which no loop state commits (asserted: no
  loop setup, LBCTL, CSR write or loop-end decrement beside them); they replace the next state of
  ``count`` (and for the restore ``start``, ``end`` and ``last``) and of ``lock``, set
  ``infl = 0`` and compute ``arm`` from the new counts. The restore takes effect before the
  ``REDIR_XRET`` redirect reaches F1, whose rebuild then arms fetch from the restored state as
  for any redirect; the handler therefore starts with both loops inactive and the interrupted
  loops resume with their saved counts and no lost back edge.
* Disarm: the rebuild of a ``REDIR_VECTOR`` redirect (``rb_vector_i``) sets ``disarm``, which
  forces ``arm`` to 0 until the rebuild of any other redirect or a loop setup leaving E1
  (``e1_lp_wr_i``, the handler's own setup; the clear at the push has already zeroed ``fcount`` of
  both loops) clears it; the return redirect rebuilds. Between the take and the push the old
  instructions still commit and decrement, but fetch takes no back edge on the handler's path;
  from the push on the counts are 0 anyway. While ``disarm`` is set the loop buffer sees lock
  mode 0 (``lb_lock_mode_o = lock & !disarm``), so handler lines are not locked with the
  interrupted program's mode. The ``arm`` flop after the clearing rebuild is valid from the cycle
  after the redirect, the first one whose F2 line is not discarded.

Exceptions keep the loops active (an exception handler that sets up loops saves them itself).

Timing
------

* W outputs: from W registers (commit, taken and mark bits of od_core, the registered match
  flags, count flags decoded from the count register, the CSR address decode) about 8 gate
  levels to ``cm_kill_young_o`` and ``cm_redirect_o.valid``, ahead of od_core's younger-commit
  and register-file write enables. The only W compare, ``pc + length == wdata`` for a CSR write
  of an end register, is muxed in for that instruction alone.
* E2: two 32-bit equality compares per loop, ending in four flops.
* State update: ``count - dec`` (``dec`` 0 to 2) and ``infl`` (4 bits), then
  ``count > infl + 1``: a 32-bit decrement and a zero detect of the upper 27 bits with a 5-bit
  compare, ending in the arm flops (about 20 levels from W registers).
* E1 setup write: the forwarded count (``e1_lp_count_i``) through ``fcount > infl + 1`` into the
  arm flop, a 32-bit zero detect after the E1 forwarding mux; ``pc + offset - 2`` from an adder
  of its own (the 12-bit ``offset - 2`` comes from the D/E1 register) through a 2:1 multiplexer
  into ``flast``. The E1 redirect decision in
  ``od_core_ex`` is a zero detect of the same count and a 13-bit compare of
  ``{pc[2:1], 0} + offset``, ending in the redirect register and the D kill, like a branch
  resolution.
* Fetch: ``hwl_*`` are registers. The F1 end detection in fetch is one 29-bit equality per loop
  between ``f1_addr[31:3]`` and ``hwl_last_o[i][31:3]`` plus a 2-bit position compare, ending in
  the F2 register; the back-edge decision in F2 uses registered match and arm bits only.

Measured (``make -f syn/syn.mk synth-unit UNIT=od_hwloop CFG=npu``, ORFS synthesis, slow corner,
ports timed as registered): 4,826 cells, worst slack 1,463 ps (CSR write data through the count and
the fetch-side copy into an ``arm`` flop; into ``flast`` 1,466 ps); register-to-output slack 1,656
ps (the W outputs about 0.8 ns after the clock edge). The E1 setup inputs are not among the twenty
worst distinct paths (the twentieth has 1,837 ps with the unit's registered-port delays), which
leaves room for their real arrival after the E1 adder and forwarding multiplexer.

Assertions (``ifndef SYNTHESIS``): ``hwl_edge_i`` has at most one bit and never comes with
``rb_valid_i``; ``w_mark_i`` entries are one-hot or zero; the
younger does not leave W when ``cm_kill_young_o``; ``infl`` neither overflows nor underflows; every
loop-state write by an ``LBCTL`` or a CSR write is followed by ``rb_valid_i`` in the next cycle;
``LPSETUP``, ``LBCTL`` and CSR writes are never accompanied by a younger committing instruction;
``e1_lp_wr_i`` never comes with ``rb_valid_i``; a setup that commits in W was in E2 (``e2_lp_*``) in
an earlier cycle.

Fetch requirements (od_fetch)
-----------------------------

* F1 source 5 (loop back edge): the start of the loop taken in F2. It is also a candidate of the
  loop-buffer lookup.
* F1: ``endm[i] = (f1_addr[31:3] == hwl_last_o[i][31:3]) & (hwl_last_o[i][2:1] >= f1_addr[2:1])``,
  registered into F2 with the BTB result.
* F2: among the loops with ``endm & hwl_arm_o``, the one whose end position ``hwl_last_o[2:1]``
  is lower wins (loop 0 on equal positions). The loop edge is not taken when the BTB predicts a
  taken branch at a position at or before that end position (the branch comes first in program
  order, or it is the last instruction of the body and leaves the counts unchanged). Otherwise
  the edge steers F1 to the start above the BTB prediction; the line is written with
  ``fl_end`` = the end position, ``fl_taken = 1``, ``fl_target`` = start and ``fl_loop_end[i]``;
  ``hwl_edge_i[i]`` is ``f2_live`` and the edge, for ITCM and AXI lines alike.
* The consistency check applies to loop ends as to predictions: an end position at the first
  parcel of a 32-bit instruction writes the line truncated without the mark and refetches from
  the next halfword; in the refetch cycle fetch raises ``hwl_undo_i[i]``.

Verification
------------

``dv/unit/hwloop/run.sh`` builds ``od_hwloop_tb`` with Verilator (assertions on, random initial
state) and runs seven named seeds of 40,000 cycles each; it ends with ``N passed, N failed``. The
testbench (one class per file: ``od_hwloop_rng``, ``od_hwloop_prog``, ``od_hwloop_iss``, and the
module ``od_hwloop_tb``) generates programs of nested loops (both loop ids, counts 0 to 6,
one-instruction bodies, inner and outer loops with a shared end, a loop setup as the last
instruction of a body, bodies that write their own count or end register), forward jumps, ``LBCTL``
and CSR writes, and models around the design the front end and pipeline the ports above describe:
fetch following ``hwl_*`` and predicting jumps taken or not, a four-entry queue, issue with
serialization (loop setups alone, not serializing) and random stalls, E1 jump resolution with the
mispredict redirect, a loop setup leaving E1 with ``e1_lp_*`` and its own redirect for a close body
or a count of zero, ``e2_lp_*``, E2 holds, commit of up to two instructions in age order, and the
rebuild on every redirect. The bench's fetch reads one instruction per cycle, so its distance rule
is instruction-granular (close when ``end - pc < 30``: at most six instructions of 24 bytes are read
with the old copy, the masked cycle included); the 13-bit line rule of ``od_core_ex`` is covered by
the top-level tests. Expected values come from ``od_hwloop_iss``, an architectural model written
from the instruction-set and registers pages: every committed instruction must be the model's next
instruction, with its back edge, next PC, refetch request, loop-buffer pulses; every cycle a CSR
read and the lock mode must show the model's state, and outside redirect cycles ``hwl_arm_o`` must
equal ``count > (marked instructions in flight) + 1``, ``hwl_start_o``/``hwl_last_o`` the model's
start and end - 2, where count, start and end are those of the youngest setup past E1 that has not
committed, and ``arm`` is 0 in the cycle after a setup left E1. Seeds ``plain_a`` to ``plain_c`` run
the fetch model as specified; their only mismatch refetches are the cases of *Loop setup* (a forward
jump inside a far body that brings fetch to its end before the setup leaves E1, an end shared with
an old loop), 1, 4 and 6 per seed; ``miss_edges``, ``bogus_edges`` and ``miss_bogus`` make fetch
miss armed ends or take back edges at unarmed ends, which the commit side must repair;
``reset_traffic`` resets at random cycles. Each seed fails if one of the events it was written for
did not occur (back edges of both loops, skips, mispredicts, rebuilds with surviving marks, dual
commits, two instructions ending the same loop in one cycle, own-count writes, CSR writes,
``LBCTL``, far setups and close or skipping setups).

Ten single-line faults were run against two seeds: seven were caught; the three that survive
are the W-stage positions of ``rb_marks_i`` (the model's W never holds an instruction over a
redirect), the end used for the E2 compare (equivalent under serialization) and the
adjustment of ``count != 0`` for the younger instruction, which only ``bogus_edges`` catches
(it needs a shared end, a one-instruction body and both passes in one bundle).

Not covered by this testbench: ``hwl_undo_i`` (the fetch model is instruction-granular and never
produces an inconsistent loop end), a W stage held across a redirect, the timing of the real
fetch unit (lines, F1/F2 split) and od_core's generation of the port values.

Top-level tests (od_core integration, both configurations, against the reference model):
``loop_basic`` (setups, nested loops with separate and shared ends, count 0 and 1, bodies of one
to five instructions with 16-bit ones, an end on a 32-bit instruction straddling a fetch line, the
loop CSRs, a branch out of a body, a predicated-off last instruction, exceptions in a body and as
its last instruction, a call from a body, an end in the middle of a 32-bit instruction, which
makes fetch raise ``hwl_undo_i`` once), ``loop_lb`` (LBCTL and ``odlbctl``), ``loop_fir``
(nested loops around a zero-overhead FIR inner loop, 2.00 instructions per cycle there) and the
random ``hwloop_mix`` streams (seeds 1 and 2); ``ind_hwloop`` and ``ind_hwloop_axi_slow``
(the independent loop test; the second runs its loops in AXI space behind a slow AXI master),
``dbg_loop_step`` and ``dbg_loop_halt`` (single step across setups and loop ends, halts in a loop
nest), ``irq_corner_loop`` and ``irq_storm_hwloop`` (interrupts between setup and body and on
loop ends, shadow-stack save and restore). With the speculative setup these, the other ``irq_*``
tests, ``dsp_mac_perf``, ``fir_axi`` and several random streams pass in both configurations. How
many mismatch refetches the commit side makes at the top level is not counted; the loop
figures of ``loop_fir`` (a 50-cycle output, the breakdown of the known-issues page) show none
there.
