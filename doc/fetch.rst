Fetch unit
==========

This page is the specification and microarchitecture of ``rtl/fetch``: the F1 and F2 stages
(``od_fetch``) and their predictor (``od_bpred``) with the branch target buffer (``od_btb``), the
bimodal table (``od_bht``), the return stack (``od_ras``) and the indirect target table with its
path history (``od_itt``). ``rtl/fetch/fetch.f`` lists the files. The align unit, which receives the
lines, is described in the align page; types are in ``rtl/pkg/od_pkg.sv``.

Summary
-------

* F1 selects the next fetch address and requests one aligned 64-bit line per cycle from the ITCM
  (``od_itcm_fetch_req_t``), or from AXI space: an uncached line from the AXI master through the
  line-request interface (``od_line_req_t``, several outstanding, in order), a cached line from
  the instruction cache (``od_ic_req_t``, doc/icache.rst).
* F2 receives the ITCM line and writes it into the fetch queue of the align unit; AXI lines are
  written when their responses arrive, in request order.
* A predicted-taken branch found by the BTB lookup in F1 steers F1 from F2: the target line is
  requested in the cycle after the branch line, so a correctly predicted taken branch loses no
  fetch cycle (at most one bubble in D, from target alignment or a full fetch queue).
* An indirect jump (and a return when the return stack is empty) takes its target from the
  indirect target table, indexed with the path history of taken transfers.
* An E1 mispredict redirect arrives registered and is used by F1 in the same cycle: exactly three
  bubbles between the branch in E1 and the target in E1, at every target alignment.
* Line pairs: an ITCM fetch that starts at the last halfword of a line reads that line and the
  next one in the same cycle from the two banks (or the loop buffer) and writes both to the fetch
  queue, so a 32-bit instruction there costs no extra fetch cycle (section Line pairs).
* Static prediction mode (``odcfg[0]``): conditional branches backward taken, forward not taken;
  the BTB still gives targets and kinds; the indirect target table is not used (an indirect jump
  takes the BTB target, a return the return stack or the BTB target).
* Hardware loops (``od_hwloop``): fetch detects the end of an armed loop body in F1 and takes the
  back edge from F2 like a predicted branch, with no lost cycle.
* Loop buffer (``od_loop_buffer``): every registered F1 address candidate is looked up in F1; on a
  hit the ITCM bank read is suppressed (the arbitration is unchanged) and the line comes from the
  buffer in F2.
* Interrupt vector read (``REDIR_VECTOR``): F1 reads the ITCM line of the vector word, F2 selects
  the word and registers it as the handler redirect of the next cycle (section below).

Ports of od_fetch
-----------------

Parameters: ``Cfg`` (``od_pkg::od_cfg_t``, default ``OD_CFG_NPU_CONTROL``; uses ``btb_entries``,
``bht_entries``, ``ras_entries``, ``axim_rd_outstanding``, ``fq_lines`` and the memory map) and the
type parameters ``itcm_req_t`` (default ``od_pkg::od_itcm_fetch_req_t``), ``itcm_rsp_t``
(``od_itcm_fetch_rsp_t``), ``line_req_t`` (``od_line_req_t``), ``line_rsp_t`` (``od_line_rsp_t``).

=====================  ====  =========================  ==========================================
port                   dir   type                       meaning
=====================  ====  =========================  ==========================================
``clk_i``              in    ``logic``                  core clock
``rst_ni``             in    ``logic``                  asynchronous reset, active low
*boot*
``boot_addr_i``        in    ``logic [31:0]``           first fetch address after reset (stable
                                                        while out of reset; bit 0 ignored)
*redirects*
``redirect_trap_i``    in    ``od_redirect_t``          trap, return, FENCE.I, debug, loop skip
``redirect_br_i``      in    ``od_redirect_t``          E1 mispredict
*prediction*
``bp_update_i``        in    ``od_bp_update_t``         resolution of a control-flow instruction in
                                                        E1 (one cycle per instruction)
``static_pred_i``      in    ``logic``                  ``odcfg[0]``: static prediction mode
*ITCM fetch port*
``itcm_req_o``         out   ``itcm_req_t``             F1 line request (``req``, ``addr``,
                                                        ``lb_hit``, ``pair``, ``addr2``,
                                                        ``lb_hit2``)
``itcm_rsp_i``         in    ``itcm_rsp_t``             ``gnt`` (registered arbiter state),
                                                        ``rdata`` and ``rdata2`` (cycle after a
                                                        granted request)
*line requests*
``line_req_o``         out   ``line_req_t``             F1 line request (``valid``, ``addr``)
``line_req_ready_i``   in    ``logic``                  the BIU takes the request
``line_rsp_i``         in    ``line_rsp_t``             response (``valid``, ``data``, ``err``),
                                                        in request order
*instruction cache*
``ic_en_i``            in    ``logic``                  ``odicctl.EN`` (register)
``ic_nc_i``            in    ``od_ic_nc_t``             the non-cacheable window (registers)
``ic_req_o``           out   ``od_ic_req_t``            F1 request of a cached line (``valid``,
                                                        ``addr``, ``pair`` = 0)
``ic_req_ready_i``     in    ``logic``                  the cache takes it (always 1)
``ic_rsp_i``           in    ``od_ic_rsp_t``            response, in request order
``ic_kill_o``          out   ``logic``                  ``kill_f2``: the cache discards every
                                                        request accepted before this cycle
*line write*
``fl_valid_o``         out   ``logic``                  a line is written to the fetch queue
``fl_addr_o``          out   ``od_pkg::line_addr_t``    line address
``fl_start_o``         out   ``logic [1:0]``            first valid halfword
``fl_end_o``           out   ``logic [1:0]``            last valid halfword
``fl_data_o``          out   ``logic [63:0]``           line data (zero in fault words)
``fl_fault_o``         out   ``logic [1:0]``            ``[k]``: instruction access fault on
                                                        bytes ``4k..4k+3`` of the line
``fl_taken_o``         out   ``logic``                  the instruction ending the line is
                                                        predicted taken
``fl_target_o``        out   ``logic [31:0]``           predicted target (zero when not taken)
``fl_loop_end_o``      out   ``logic [1:0]``            loop back edge marks (L1, L0) of the
                                                        instruction ending the line
``fl2_valid_o``        out   ``logic``                  the second line of a pair is written
                                                        after the first (``fl_valid_o`` is 1)
``fl2_data_o``         out   ``logic [63:0]``           its data (zero in fault words)
``fl2_fault_o``        out   ``logic [1:0]``            its fault words (word 1 is never used)
``fq_count_i``         in    ``logic [2:0]``            lines in the fetch queue (registered)
*hardware loops (od_hwloop)*
--------------------------------------------------------------------------------------------------
``hwl_arm_i``          in    ``logic [1:0]``            the next arrival at the end of loop ``i``
                                                        takes the back edge (register)
``hwl_start_i``        in    ``logic [1:0][31:1]``      loop start (register)
``hwl_last_i``         in    ``logic [1:0][31:1]``      last parcel of the body, ``end - 2``
``hwl_edge_o``         out   ``logic [1:0]``            F2 takes the back edge of loop ``i``
                                                        (``f2_live``; at most one bit)
``hwl_undo_o``         out   ``logic [1:0]``            the refetch of this cycle discards the
                                                        back edge of loop ``i`` taken last cycle
*loop buffer (od_loop_buffer)*
--------------------------------------------------------------------------------------------------
``lk_cand_o``          out   ``line_addr_t [7]``        F1 candidates: trap redirect, handler
                                                        redirect, mispredict redirect, refetch,
                                                        loop start, predicted target,
                                                        held/sequential (registers or muxes of
                                                        registers with registered selects)
``lk_sel_o``           out   ``logic [7]``              which candidate is ``f1_addr`` (one-hot,
                                                        0 for the boot address)
``lk_line_o``          out   ``line_addr_t``            ``f1_addr[31:3]``
``lk_fire_o``          out   ``logic``                  F1 fires
``lk_hit_i``           in    ``logic``                  the F1 line is in the buffer
``lk_pair_o``          out   ``logic``                  F1 fetches a pair (the second line
                                                        is ``lk_line_o + 1``)
``lk_hit2_i``          in    ``logic``                  the second line is in the buffer
``lb_f2_kill_o``       out   ``logic``                  the F2 line is discarded (``kill_f2``)
``lb_f2_wdata_o``      out   ``logic [63:0]``           ITCM data of the F2 line (allocation)
``lb_f2_hit_i``        in    ``logic``                  the F2 line comes from the buffer
``lb_f2_rdata_i``      in    ``logic [63:0]``           its data
``lb_f2_hit2_i``       in    ``logic``                  the second line of the F2 pair comes
                                                        from the buffer
``lb_f2_rdata2_i``     in    ``logic [63:0]``           its data
*vector read*
``vec_done_o``         out   ``logic``                  F2 holds the live vector line: the word is
                                                        read (to ``od_trap``)
``vec_valid_o``        out   ``logic``                  handler redirect, an F1 source this cycle
                                                        (register)
``vec_pc_o``           out   ``logic [31:0]``           handler address: the vector word, bit 0
                                                        cleared (register)
*PMP fetch*
``priv_i``             in    ``logic [1:0]``            current privilege (``od_csr`` ``priv_o``)
``pmp_line_o``         out   ``line_addr_t``            ``f1_addr[31:3]``
``pmp_priv_o``         out   ``logic [1:0]``            privilege the F1 line is checked with
                                                        (fetch privilege, below)
``pmp_allow_i``        in    ``logic [1:0]``            ``[k]``: bytes ``4k..4k+3`` of the F1 line
                                                        may be executed (combinational)
*events*
``itcm_read_o``        out   ``logic``                  one pulse per fetch cycle that reads at
                                                        least one ITCM bank (req & gnt & a line
                                                        of the request misses the loop buffer)
=====================  ====  =========================  ==========================================

``od_core`` connects ``fl_*`` to od_align's ``fl_*_i`` and ``fq_count_o`` to ``fq_count_i``; the
align unit's ``flush_i`` is ``redirect_trap_i.valid | redirect_br_i.valid``.

F1: next fetch address
----------------------

The F1 address ``f1_addr`` is chosen in this priority order; every source is a register:

1. the boot address, in the first cycle after reset;
2. ``redirect_trap_i`` (trap, return, FENCE.I refetch, debug, loop skip, interrupt vector);
3. the handler redirect of a vector read (``vec_valid_o``, section Interrupt vector read);
4. ``redirect_br_i`` (E1 mispredict);
5. the refetch after an inconsistent prediction or loop end (F2 below; internal, registered);
6. the hardware-loop back edge decided in F2 (the loop start, below);
7. the predicted target of the line in F2;
8. the held or sequential address ``f1_pc_q``.

The two redirect ports come from registers in ``od_trap`` and ``od_core_ex`` and enter the select
last. The sources fall into three groups: ``redirect_trap_i``, ``redirect_br_i`` and the internal
sources (1 and 3 to 8, a multiplexer of registers with selects from registered state,
``int_addr``). Each group's address is decoded on its own, in parallel: the ITCM and AXI region
compares, the non-cacheable window compare, the address part of the pair condition (Line pairs)
and the ITCM line index of the next line. ``f1_addr`` and its decode are then an AND-OR of the
three groups with the one-hot group select (the trap redirect unless the boot cycle; else the
mispredict unless the handler redirect; else the internal group), so a redirect port reaches the
ITCM request, the line requests and the loop-buffer select through that AND-OR and a few gates.

``f1_pc_q`` is loaded every cycle: with the next line address (``f1_addr[31:3] + 1``, offset 0)
when F1 *fires*, else with ``f1_addr`` itself, so a redirect or a prediction that F1 cannot take at
once is kept until it can. The halfword offset ``f1_addr[2:1]`` is the first valid halfword of the
line.

Source of the line, by ``od_pkg::addr_region`` of ``f1_addr``:

* ITCM: ``itcm_req_o.req``; F1 fires when ``gnt`` is 1. ``gnt`` depends only on registered arbiter
  state, so F1 can use it within the cycle. ``itcm_req_o.lb_hit`` is the loop buffer's
  ``lk_hit_o``: the arbiter and the bank controller decide as for a read and only the bank's RAM
  read is suppressed, so the grant, the other requesters' cycles, the bank's merge and
  write-back cycles and the cycle count never depend on what the buffer holds.
* AXI (any address outside the TCMs and the core-local region), of one of two classes:
  *uncached* when ``ic_en_i`` is 0 or the line is in the non-cacheable window
  (``ic_nc_i.en & (((f1_addr ^ base) & mask)[31:5] == 0)``, doc/icache.rst), else *cached*. An
  uncached line is requested on ``line_req_o.valid`` and F1 fires when ``line_req_ready_i`` is 1;
  a cached one on ``ic_req_o.valid`` and F1 fires when ``ic_req_ready_i`` is 1. The class compare
  is an exclusive or, an and and a 27-input reduction of ``f1_addr`` with registers, beside the
  region decode.
* X DTCM, Y DTCM and the core-local region are not executable: F1 fires without a request and the
  line becomes a fault line (zero data, both ``fl_fault_o`` bits) in F2. So does an AXI line
  whose needed words the PMP denies (below).

PMP: ``pmp_line_o`` gives the F1 line to ``od_pmp``; its two allow bits are registered into F2
when F1 fires (``f2_allow_q``) and go with an AXI line into the F2 FIFO. A word that is not
allowed is a fault word of the queue write (its data cleared). An AXI line whose needed words
(word 1 alone when ``f1_addr[2]`` is 1) are all denied is not requested. ITCM and loop-buffer
lines are always read and checked on use: every fetch is checked on its address, wherever the
line comes from (doc/pmp.rst).

Fetch privilege (``pmp_priv_o``, doc/pmp.rst): the check uses machine privilege for every fetch
started by a ``REDIR_TRAP`` or ``REDIR_VECTOR`` redirect of ``redirect_trap_i`` and for its
successors (sequential lines, predicted targets, loop back edges, E1 mispredicts and the handler
redirect of a vector read) until the next ``redirect_trap_i`` redirect of another cause; every
other fetch uses ``priv_i``. ``fetch_m_q`` holds the mode between redirects; in the redirect cycle
the cause decides. The rule exists for the interrupt entry, which switches ``od_csr`` to machine
mode only at its push, after the vector read and possibly after the handler's first fetches: the
handler executes in machine mode and is checked so. For a trap, a return (``REDIR_XRET``: MRET or
interrupt return) and a refetch the registered redirect reaches F1 in the cycle after the W
event that switched the privilege, so ``priv_i`` is already the privilege the fetched code
executes in (the return target is checked at the privilege returned to). The select is a 2:1
multiplexer of registers in front of ``od_pmp``'s per-entry X permission select, beside the
address compare.

Conditions, all from registers: room in the fetch queue,
``fq_count_i + (line in F2) + (live AXI requests) < Cfg.fq_lines``; for an AXI request, fewer
than ``Cfg.axim_rd_outstanding`` requests of its class counted: for an uncached line the
uncached requests outstanding (live and to be dropped: each holds a BIU read credit until its
response), for a cached line the cached requests in the cache's queue (live only: a redirect
empties it); and no live AXI request of the other class (``live_cached_q`` gives the class of the live ones); for an
ITCM or fault line, no live AXI request, so that queue writes stay in program order. In a redirect or
refetch cycle everything that is discarded counts as free. A request whose
handshake does not complete may change or disappear in the next cycle (the BIU and the arbiter
sample a request only when it is accepted).

F2: prediction and queue write
------------------------------

The BTB, the bimodal row, the indirect target table entry and the loop-end match are looked up
on ``f1_addr`` in F1 and registered into F2 when F1 fires (in ``od_bpred``, section below). In
F2:

* *Taken decision* (registered inputs only): BTB hit, and for a conditional branch the counter of
  the branch's halfword (its bit 1), or in static mode the entry's backward bit. Jumps, calls and
  returns are taken on a hit. The target is the return-stack top for a return when the stack is
  not empty; else, for an indirect jump or a return outside static mode, the indirect target
  table entry when it is valid; else the BTB target.
* A taken decision steers F1 in the same cycle (source 6), pushes the return address
  (``{line, pos} + 2``, the halfword after the call's last parcel) on a call, pops on a return,
  and shifts the transfer into the speculative path history.
* The line goes to the queue with ``fl_start`` = F1 offset, ``fl_end`` = the branch position when
  taken, else 3.
* ITCM and fault lines are written at the end of F2; an ITCM line that hit in the loop buffer takes
  the buffer's ``f2_rdata_o`` instead of the bank data. For an AXI line the F2 fields are queued in a
  small FIFO (``od_fifo``, ``Cfg.axim_rd_outstanding`` entries, fall-through) and the line is
  written when its response arrives; ``line_rsp_i.err`` gives a fault line (data forced to zero).

Consistency check. At the queue write the fetch unit parses the line's valid halfwords for
instruction boundaries, starting from a carry bit that says whether the first valid halfword is the
second parcel of a 32-bit instruction (the previous line in the stream ended with a first parcel).
If a predicted position is the *first* parcel of a 32-bit instruction (possible only when code is
entered at two different parcel alignments or after code changed), the prediction is inconsistent:
the line is written truncated at the position with ``fl_taken_o = 0``, the BTB entry is invalidated
(an E1 invalidation in the same cycle takes the port first; the entry then causes one more refetch
later), and in the next cycle a refetch (source 4) fetches from the following halfword, kills F2,
drops in-flight AXI responses and restores the return stack from its resolved copy; the fetch queue
is kept. The 32-bit instruction then takes its second parcel from the refetched line, which is the
sequential continuation. The carry restarts at 0 after a redirect and after a consistent taken line.

Line-request interface
----------------------

Two registered counts limit the requests, one per class, each at most
``Cfg.axim_rd_outstanding``: ``unc_q`` counts accepted uncached requests without a response
(live or to be dropped), ``cq_q`` the cached requests in the cache's queue. On a redirect or
refetch (``kill_f2``), ``drop`` becomes the number of uncached requests outstanding that are not
answered in that cycle; the next ``drop`` responses of ``line_rsp_i`` are discarded, and the F2
FIFO is emptied. Cached requests are discarded by the cache itself (``ic_kill_o``), which removes
them from its queue and answers none of them after that cycle, so ``cq_q`` drops to 0 in the
redirect cycle and they add nothing to ``drop``. A request of the redirect cycle itself is kept.
``live = unc_q - drop + cq_q`` holds queue room. The live requests are of one class (so one of
the two terms is 0): a response is taken from ``ic_rsp_i`` when it is valid, else from
``line_rsp_i`` (a dropped ``line_rsp_i`` response may arrive in the cycle of a live ``ic_rsp_i`` one). A response
never waits (the requester has room for it by construction) and arrives at least one cycle after
its request: a cache hit in the cycle after it (F2), and the line is written at the end of F2 as
an ITCM line.

Predictor (od_bpred)
--------------------

``od_bpred`` holds the prediction structures below, the F2 registers of their lookup results, the
F2 taken decision and the registered update; ``od_fetch`` gives it the F1 address and fire, the
F2 line state and the redirect (``restore_i`` = ``kill_f2``) and takes the decision (taken,
position, kind, target). Lookup is enabled for every line but the vector line (which predicts
nothing). Every structure is in flops, every control bit (valid bits, counters, stack
pointers, histories) is reset: the predictor state, and with it the cycle count, is a
function of the program executed since reset.

Branch target buffer (od_btb)
-----------------------------

``Cfg.btb_entries`` entries (64 npu-control, 8 sensor-hub), direct mapped on the low bits of the
line address, in flops. Entry: valid, full tag (remaining line-address bits), position (halfword
index of the branch's last parcel in its line), kind (``CF_BRANCH``, ``CF_JAL``, ``CF_JALR``,
``CF_CALL``, ``CF_RET``), target ``[31:1]`` and a backward bit (target below the branch PC). The
entry belongs to the line that holds the last parcel, so a 32-bit branch that straddles two lines
is predicted when the second line is fetched. Lookup (F1, combinational): hit when valid, the tag
matches and the position is at or after the F1 offset. One branch per line is predicted; two
taken branches in one line share the entry. FENCE.I does not clear the BTB: an entry left by
changed code costs one mispredict or refetch at its next use and is invalidated then (the
CF_NONE update below), which keeps that path testable.

Why direct mapped: a two-way set-associative organisation of the same entries (both ways of a
set read and compared in parallel, two branches of a line held at once) was built and measured.
With the indirect target table it gave ``ctrl_ipc`` 412 mispredicts in 20,000 cycles and
``ctrl_ipc_asm`` 402 in 14,144, against 421 in 20,031 and 410 in 14,168 direct mapped (``make
test``, npu-control; sensor-hub 726 and 551 against 714 and 550). It halves the number of
indices: in sensor-hub (4 sets) a call of the main program evicted the return of ``loop_lb``'s
measured routine, whose first pass then read two wrong-path lines (``loop_lb_sensor`` figure
#2: 514 ITCM reads, limit 512). The gain did not pay for the aliasing and the 3,700 cells
(``make synth-unit UNIT=od_btb CFG=npu``: 28,365 cells against 24,672).

Since every taken resolution writes the entry of its line's index, a taken branch on the same
index as another replaces that branch's entry, and which branches share an index depends on
``Cfg.btb_entries``: the same code can keep a loop branch predicted in npu-control and lose its
entry on every pass in sensor-hub, or the reverse. A test that counts mispredicts therefore
places a branch whose prediction it relies on at an index that no other taken branch of the
measured code uses in any configuration (for example, that branch on an odd line and all others
on even lines: bit 0 of the line address is an index bit of every BTB size).

Indirect target table and path history (od_itt)
-----------------------------------------------

``Cfg.btb_entries`` entries (64 / 8) of a valid bit and a target ``[31:1]``, direct mapped,
untagged, indexed by a hash of the path history and the line address. It predicts the target of
an indirect jump (``CF_JALR``), whose target the BTB holds only once per entry, and of a return
found with an empty return stack (a ``C.JR`` through ``t0`` is a return by the link-register
rule; threaded code dispatches with it).

Path history: a 16-bit register that takes one step per taken control transfer (branch, jump,
call, return; never a hardware-loop back edge, which the branch unit does not resolve):
``h' = (h << 5) ^ c``, with the 12-bit contribution
``c = target[12:1] ^ {lp[10:0], 1'b0}``, ``lp`` the halfword address of the transfer's last
parcel. The register therefore holds 12 bits of the last taken transfer, 11 of the one before,
6 and 1 of the two before that, from the addresses of both ends of each. Two copies, as for the
return stack:

* the speculative history, stepped in F2 by a taken prediction that is used (``f2_live``, not a
  loop back edge), with the predicted target;
* the resolved history, stepped by the registered update of a taken resolution (any kind but
  ``CF_NONE``), with the resolved target, in program order;
* on every redirect and refetch the speculative history is loaded from the resolved history
  including the update of that cycle: in a mispredict redirect's cycle the registered update is
  the mispredicted instruction's own, so fetch restarts with the history of the correct path.

Index: ``fold(h) ^ fold(line)``, where ``fold`` is the exclusive or of the value's
``log2(btb_entries)``-bit slices (16 history bits, 29 line-address bits). The lookup in F1 uses
the history the F1 line sees: the next value of the speculative register (the restore value in
a redirect cycle, else the register stepped by the F2 line's prediction), so a transfer in F2 is
part of the index of the line it jumps to. The write (registered update of a taken ``CF_JALR`` or
``CF_RET``) uses the resolved history before that transfer and the line of its last parcel: the
entry fetch read, whenever the path since the last redirect was predicted correctly.

A trap taken at W after a younger control transfer resolved in E1 leaves that transfer in the
resolved history (and a call or return in the resolved stack); this changes predictions, never
a result, and the state stays a function of the program.

Bimodal table (od_bht)
----------------------

``Cfg.bht_entries`` 2-bit saturating counters (512 / 64) in flops, reset to weakly not taken
(``01``). Counter index: the halfword address of the branch's last parcel; the table is organised
as rows of four (one per halfword of a line) so that F1 reads the row of the line and F2 selects
the counter at the BTB position.

Return stack (od_ras)
---------------------

``Cfg.ras_entries`` entries (4 / 2), circular (a push on a full stack overwrites the oldest
entry; a pop on an empty one returns nothing, and the indirect target table or the BTB gives
the target). Two copies: the
speculative stack, pushed and popped in F2 by predictions, and the resolved stack, pushed and
popped by ``bp_update_i`` in program order, in the cycle the update arrives (its valid and kind
come from E1 pipeline registers, so this path is short). On every redirect and refetch the
speculative stack (entries, pointer and count) is loaded from the resolved stack including the
update of that cycle, which repairs it after a mispredict whether the branch unit presents the
update in the cycle before its redirect or in the same cycle.

Prediction update
-----------------

``bp_update_i`` is valid for one cycle per control-flow instruction resolved in E1 (the cycle
before its ``redirect_br_i``, or the same cycle), only for instructions that are not discarded
(an instruction discarded in E1 by a flush, the mispredict of an older branch or an interrupt
take sends no update and no redirect and counts no mispredict event; one on the program's path
is fetched again, after a return from the interrupt for a take, and resolves then), and for a
non-control-flow instruction that was predicted taken (``kind = CF_NONE``, ``mispredict = 1``,
which the branch unit must treat as a mispredict to ``pc + len``). The return stack takes it at
once; for the BTB, the bimodal table, the resolved path history and the indirect target table
it is registered and applied the next cycle:

* taken with any kind but ``CF_NONE``: the BTB entry of the last parcel's line is written
  (position, kind, target, backward bit ``target < pc``) and the resolved path history steps;
* taken ``CF_JALR`` or ``CF_RET``: the indirect target table entry of the resolved history and
  the line is written with the target;
* ``CF_BRANCH``: the counter is incremented when taken, decremented when not;
* ``CF_NONE`` with ``mispredict``: the BTB entry of that line is invalidated if its tag matches;
* ``CF_CALL``: push ``pc + 2`` (RVC) or ``pc + 4`` on the resolved stack; ``CF_RET``: pop.

Kinds as decode must classify them (RISC-V link-register hints, link = x1 or x5):

=========================================  ===========================================
instruction                                kind
=========================================  ===========================================
BEQ..BGEU, C.BEQZ, C.BNEZ, BRF             ``CF_BRANCH``
JAL, C.J with rd not a link register       ``CF_JAL``
JAL rd = link, C.JAL                       ``CF_CALL``
JALR rd = link, C.JALR                     ``CF_CALL`` (also when rs1 is the other link)
JALR rd = x0 and rs1 = link, C.JR rs1 =    ``CF_RET``
link
other JALR, C.JR                           ``CF_JALR``
=========================================  ===========================================

Cycle diagrams
--------------

Predicted-taken branch ``B`` in line ``A`` (BTB hit), target ``T``::

   cycle       1      2      3      4      5
   F1          A      T      T+8    T+16
   F2                 A*     T      T+8
   D                         ..B    T..    T+8..

   * BTB hit registered in cycle 1; in cycle 2 F2 steers F1 to T.

No fetch cycle is lost. D loses one cycle in two cases only, both fixed by the code layout:

* the first instruction at ``T`` is a 32-bit instruction at halfword 3 (it needs ``T+8``), the
  queue has nothing older to decode, and the queue had room for one line only when ``T`` was
  fetched, so no pair was read (Line pairs); a target at halfword 3 gives a bundle of one
  instruction in every case;
* the fetch queue had no room when ``T`` would have been requested (fetch ran ahead of decode, for
  example through lines with few valid halfwords). When ``B`` is in D, at most the line before
  ``A`` and ``A`` itself are held, so ``T`` is requested at the latest in that cycle and the loss
  is never more than one cycle.

The rule is the same for every kind of target, with or without the loop buffer.

E1 mispredict of branch ``B``, correct path ``T``::

   cycle          1      2      3      4      5
   E1             B      -      -      -      T
   D              x      -      -      T
   F2             x      -      T
   F1             x      T      T+8
   redirect_br_i         valid

   x: wrong path, discarded. Cycle 2: F1 fetches T; the queue and the bundle are flushed.

Exactly three bubbles in E1 (cycles 2 to 4) at every alignment of ``T``, provided the ITCM
grants the request in cycle 2 (a data-side ITCM access reserved one cycle ahead refuses the
fetch grant and delays F1 by its length, for a single line and a pair alike). When ``T`` is the
last halfword of its line, F1 reads ``T`` and ``T+8`` as a pair in cycle 2 (Line pairs), so a
32-bit first instruction at ``T`` is complete in D in cycle 4 as well. A trap or return redirect
has the same timing from the cycle it arrives.
In the redirect cycle the room check counts the fetch queue, F2 and live AXI requests as empty,
since all of them are discarded, so F1 always has room then.

Line pairs
----------

A *pair* is an F1 fetch that reads two lines in one cycle: the F1 line ``L = f1_addr[31:3]`` and
its successor ``L + 1``. The ITCM banks interleave on bit 0 of the line address, so the two lines
are always in different banks. F1 fetches a pair exactly when all of these hold (all but the
last two are functions of ``f1_addr``, which is a multiplexer of registers):

* ``f1_addr[2:1] = 3``: the fetch starts at the last halfword of its line. Sequential lines start
  at halfword 0, so only a fetch that starts at a target does: an E1 mispredict, a redirect of
  ``od_trap`` (trap, MRET and interrupt return, FENCE.I and W refetches, debug resume, loop skip),
  the handler redirect of an interrupt vector read, fetch's own refetch, a hardware-loop back edge,
  a predicted target, or one of these held in ``f1_pc_q``;
* the line is in the ITCM, and ``L + 1`` is in the ITCM too (not the last line of the ITCM);
* it is not an interrupt vector-line read;
* no armed hardware loop ends at halfword 0 of ``L + 1`` (``hwl_arm_i[i]`` and ``hwl_last_i[i] =
  {L + 1, 2'b00}``, compared as ``f1_addr[31:3] == hwl_last_i[i][31:3] - 1``): that back edge is
  taken by the fetch of ``L + 1`` from halfword 0, which a pair would skip;
* the fetch queue has room for two lines: ``reserved + 2 <= Cfg.fq_lines`` with ``reserved`` of
  the room check (F1 section). In a redirect cycle the queue counts as empty, so every redirect
  to a last halfword reads a pair; a predicted target or a back edge whose queue has room for one
  line only fetches ``L`` alone, as without pairs.

The pair is one request on the ITCM fetch port (``pair = 1``, ``addr2 = L + 1``: the upper bits
of ``L`` with the incremented ITCM line index of the selected group, which does not wrap in a
pair; ``addr2`` is defined only with ``pair``) and one grant: the arbiter grants both banks or neither
(doc/tcm.rst). A refused pair is retried like a single line (``f1_pc_q`` holds the address).

The loop buffer looks up both lines in F1 (doc/loop_buffer.rst): ``lk_hit_i`` suppresses the bank
read of ``L`` (``lb_hit``), ``lk_hit2_i`` that of ``L + 1`` (``lb_hit2``); either line can come
from the buffer and the other from its bank. Hit or miss of either line changes nothing but the
bank reads.

The BTB, the bimodal row and the loop-end match of ``L`` are looked up in F1 as for every fetch.
There is no BTB lookup of ``L + 1``.

F2 of a pair (``f2_pair_q``), when the F2 line is kept:

* ``L`` is written as a normal line (``fl_start`` 3, its prediction or back edge at halfword 3,
  the consistency check).
* The second line is written in the same cycle (``fl2_valid_o``) unless ``L`` ends in a predicted
  transfer or a back edge, or the consistency check of ``L`` refetches. It occupies a queue entry
  after ``L`` with the line address ``L + 1`` and the valid halfword 0 only (``fl_start`` =
  ``fl_end`` = 0), never taken (no prediction, no back edge: a loop end there prevents the pair).
* F1 continues, when the second line is written, at ``{L + 1, 2'b01}`` (``f1_pc_q``; the line
  ``L + 1`` is fetched again, with its BTB, bimodal and loop-end lookup from halfword 1). When the
  second line is not written, F1 continues at the target of ``L`` (prediction, back edge or
  refetch) or at a redirect.
* Data of the second line: ``rdata2`` of the ITCM port, or the buffer's second F2 data on a hit.
  PMP: word 0 of ``L + 1`` is checked by the F1 check of the same cycle, whose line is then
  ``L + 1`` (``pmp_allow_i[0]``, same fetch privilege, since no redirect of od_trap is in F1 in a
  cycle that writes the second line); a denied word is a fault word (zero data, ``fl2_fault_o``).
* The consistency check carries from ``L`` into the second line and from the second line into
  the next line written (the fetch of ``L + 1`` from halfword 1).

Consequences, each a static function of the code layout:

* Every redirect to the last halfword of an ITCM line has the timing of a redirect to any other
  halfword: the first instruction is in D two cycles after the redirect, 16 or 32 bits. The first
  bundle after it holds one instruction (the next one is in ``L + 1`` from halfword 1, written
  one cycle later).
* A control transfer whose last parcel is halfword 0 of ``L + 1`` (a 32-bit instruction at
  halfword 3 of ``L``, or a 16-bit instruction at halfword 0 of ``L + 1`` after a 16-bit one at
  halfword 3 of ``L``) is not predicted when it is reached through a pair: it resolves in E1, a
  taken one as a mispredict (three cycles). Reached sequentially it is predicted as usual.
* An armed hardware-loop end at halfword 0 of ``L + 1`` prevents the pair: a redirect or back
  edge to halfword 3 of ``L`` whose 32-bit instruction there is the last of such a loop body
  (for example a one-instruction body) costs the one cycle of a single-line fetch, as before
  pairs.
* ``L + 1`` is read twice (in the pair and by the next fetch); the second read is suppressed by
  the loop buffer when the line is there. ``itcm_read_o`` (``mhpmcounter3``) counts fetch cycles
  that read at least one ITCM bank, so a pair counts once; the hit event (``mhpmcounter4``)
  counts F1 fires whose line ``L`` hits.
* Lines fetched from AXI space, cached ones included, are never paired: a 32-bit instruction at
  the last halfword of an AXI line waits for the next line (uncached fetch has no fixed timing;
  the cache's pair path is not used in this tree, doc/known_issues.rst).

Timing
------

The F1 address multiplexer has registered selects (boot, the two redirects, refetch, F2 taken
decision from registered BTB, counter, static-mode, table and stack state). The region,
non-cacheable window, pair and next-index decodes are made per group before the group AND-OR (F1
section), so from a redirect port the ITCM request, the line requests and the loop-buffer select
are the group select, the AND-OR and the request gates. The static-mode bit is ``od_core_fe``'s
copy of ``odcfg[0]`` (a register of the unit, written from the CSR write bus like ``od_csr``'s).
The queue-write fields are selected by ``axi_head`` (FIFO count and F2 source, registers), not by
the killed FIFO valid, so a redirect port reaches the line write only through ``fl_valid_o``.
``f1_addr`` then feeds the ITCM address, the BTB read
(``btb_entries``:1 multiplexer and tag compare), the bimodal row read,
the indirect target table read (its index: the speculative history's next value, an exclusive or
of registers selected by the registered F2 decision, folded with ``f1_addr``'s line bits in three
levels of exclusive or, then a ``btb_entries``:1 multiplexer) and the line incrementer of
``f1_pc_q``, all ending in registers. The F2 target is a 3:1 multiplexer of registers (stack top,
table, BTB). The ITCM
``gnt`` and the BIU ``ready`` only enable registers. The consistency check (two bits per
halfword, four halfwords) follows the ITCM data in F2 and ends in the queue registers and the
refetch register. No path has more than one 29-bit incrementer or one tag compare. Measured by
``make synth-unit UNIT=od_fetch CFG=npu`` (and ``UNIT=od_bpred``, ``UNIT=od_itt``), and with the
layout's port budgets on ``od_core_fe`` (doc/timing.rst gives the figures).

Assertions
----------

Redirect PCs are halfword aligned; a pair only from an ITCM line at halfword 3 with room for two
lines; the queue-write select ``axi_head`` equals the FIFO's valid flag in every cycle without a
kill; the second line written only with the first; no response without an outstanding request of its class; the two
counts and the drop count within range, and the count of the class that is not live holds no live
request; at most one queue write per cycle and never into a full queue; ITCM and
AXI queue writes never coincide; live AXI requests are of one class; no cached response while an
uncached request is live and no uncached live response while a cached request is live; the F1 source select is one-hot; return-stack push and pop never
coincide; a used prediction has a taken decision; an indirect target table write comes with a
step of the resolved history.

Hardware loops
--------------

The loop registers come from od_hwloop (doc/hwloop.rst), all registered there: the fetch-side
copy, written when a loop setup leaves E1 and rebuilt on every redirect. od_hwloop holds ``arm``
of a loop at 0 in the cycle after a setup wrote it, and every other change comes with a redirect,
so an F1 match against an old ``last`` never meets a new ``arm``.

* F1: ``endm[i] = (f1_addr[31:3] == hwl_last_i[i][31:3]) & (hwl_last_i[i][2:1] >= f1_addr[2:1])``,
  registered into F2 with the BTB result (one 29-bit equality per loop).
* F2: among the loops with ``endm & hwl_arm_i`` the one whose end position ``hwl_last_i[i][2:1]`` is
  lower wins, loop 0 on the same position. No back edge is taken when the BTB predicts a taken
  transfer at or before that position (it comes first in program order, or it is the body's last
  instruction, whose taken transfer leaves the counts alone). Otherwise the back edge is source 5
  of F1 (``hwl_start_i`` of the winner), above the BTB prediction, and the line is written with
  ``fl_end`` = the end position, ``fl_taken`` = 1, ``fl_target`` = start and ``fl_loop_end`` set for
  that loop. ``hwl_edge_o[i]`` is ``f2_live`` and the back edge, for ITCM and AXI lines alike. A
  back edge does not push or pop the return stack (a call or return predicted after the end
  position is not reached).
* The consistency check applies to loop ends as to predictions: an end position at the first
  parcel of a 32-bit instruction writes the line truncated without the mark and refetches from the
  next halfword; the BTB entry is left alone (the transfer was the loop's) and in the refetch cycle
  ``hwl_undo_o[i]`` tells od_hwloop that the back edge is discarded.
* A back edge costs no cycle, and a one-line body is fetched once per cycle (from the loop buffer
  from its second pass). The commit side (od_hwloop) checks every back edge fetch took or missed
  and refetches on a difference, so a missed or wrong back edge costs a refetch, never a wrong
  result.

Loop buffer
-----------

Fetch drives the lookup of od_loop_buffer (doc/loop_buffer.rst) with the seven registered F1
sources after the boot address as candidates (the buffer is empty after reset; the trap redirect
and the handler redirect are candidates of their own) and the one-hot part of the F1 select; the
two redirect ports are looked up without the allocation bypass (``KillCand``), since either of
them discards F2 and so allocates nothing in its cycle; ``lk_line`` = ``f1_addr[31:3]``, ``lk_fire`` = F1 fires. In F2 it gives the
kill of the F2 line and the bank data for the allocation, and takes the buffer's data on a hit.
``f2_fault`` is 0: PMP does not enter the buffer (every fetch, hit or not, is checked on its F1
address, doc/pmp.rst), and fault lines never come from the ITCM. The hit event (F1 fires with a hit) goes to
``mhpmcounter4``, and ``itcm_read_o`` (``mhpmcounter3``) counts only reads without a hit.

Interrupt vector read
---------------------

``od_trap`` registers ``REDIR_VECTOR`` with ``pc`` = ``{odvtab[31:9], ID, 2'b00}`` at an interrupt
take (and again at a late arrival or a tail chain). Fetch then, with the timing of any redirect:

* cycle ``r`` (the redirect is valid): F1 selects the vector address like a trap redirect and
  requests its ITCM line; the queue, F2 and live AXI requests are discarded as for any redirect.
  If the ITCM does not grant, ``vec_pend`` keeps the request a vector read while F1 retries the
  held address (another registered redirect cancels it).
* cycle ``r + 1`` (F2 of the vector line, ``f2_vec`` set): address bit 2 selects the word from the
  bank data, or from the loop buffer on a hit (a hit on the vector line is legal and gives the
  same data); the word is registered as the handler address and ``vec_done_o`` is 1. The line is
  not written to the fetch queue, it predicts nothing (no BTB, bimodal, return-stack or loop back
  edge), and the loop buffer sees it killed (no allocation, no use). F1 does not fire in this
  cycle (the room check counts it as full), so F2 and the queue are empty in ``r + 2``.
* cycle ``r + 2``: the handler redirect (``vec_valid_o``, ``vec_pc_o``) is the F1 source at the
  priority of ``redirect_trap_i``, below it: a trap, return or refetch redirect registered by
  ``od_trap`` in ``r + 1`` (an old instruction traps and cancels the entry) wins and the handler
  redirect is dropped. The handler's first line is in F2 in ``r + 3`` and in D in ``r + 4``.

A later registered redirect supersedes a vector read in progress: in ``r + 1`` it kills F2 (no
``vec_done_o``), in ``r + 2`` it wins over the handler redirect. The align unit is not flushed by
the handler redirect (it is empty); ``od_hwloop`` is disarmed by the ``REDIR_VECTOR`` rebuild
(hardware-loop page). With the take in cycle 2 of the entry cycle table (trap page), ``r`` = 3,
``vec_done_o`` in 4, the handler redirect in 5 and the first handler instruction in D in 7.
Timing: the word select is a 2:1 multiplexer after the loop-buffer/bank multiplexer of the F2
data, into a 31-bit register. Assertions: the vector line is in the ITCM, no queue write and no
F1 fire while the word is read, F2 empty with the handler redirect.

The vector read is not checked by the PMP (doc/pmp.rst): the word is selected from the F2 line
data before the PMP fault words are cleared (``itcm_f2_data``), and the vector line never enters
the queue. The handler's fetches are checked with machine privilege (fetch privilege, below).
