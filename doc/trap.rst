CSRs and trap unit
==================

This page is the microarchitecture of ``rtl/trap``: the CSR file ``od_csr`` and the trap unit
``od_trap`` with its two submodules, the interrupt sequencer ``od_trap_seq`` and the trap unit's
own CSRs with the shadow stack, ``od_trap_regs``. The architectural content of each CSR is on the registers page; causes
and CSR numbers are in ``rtl/pkg/od_isa_pkg.sv``. ``rtl/trap/trap.f`` lists the files.

Partition
---------

``od_csr`` holds the privilege mode and every standard CSR (trap CSRs, counters, ID registers)
plus ``odcfg``; it answers the E1 read, merges the answers of the other units that own CSRs,
decides legality of every access, and applies W writes and trap updates. ``od_trap`` turns the W
stage's exception, MRET, WFI and refetch events into the registered redirect, the flush of all
younger stages and the update command for ``od_csr``. Both are in the W clock edge: an exception
or MRET changes the CSRs and the privilege at the end of the W cycle, the redirect reaches F1 in
the next cycle.

Privilege encoding (ports ``priv_o``/``priv_i``, ``mstatus.MPP``): ``2'b11`` machine,
``2'b00`` user.

CSR access protocol
-------------------

CSR instructions are serializing: they are alone in E1, E2 and W.

* E1: ``od_core`` drives ``rd_req_i`` (``re`` for every CSR instruction, also with ``rd = x0``)
  and ``rd_we_i`` (the instruction writes: CSRRW/CSRRWI always, CSRRS/CSRRC/CSRRSI/CSRRCI when
  ``rs1``/``uimm`` is not zero). ``od_csr`` returns ``rdata_o`` (merged over all units) and
  ``illegal_o`` in the same cycle. Reads have no side effects. ``od_core`` computes the new value
  (write, set, clear) from ``rdata_o``; an illegal access raises illegal instruction at W.
* W: when the instruction commits, ``od_core`` broadcasts ``od_csr_wr_t`` (``we``, number, new
  value) to ``od_csr`` and to every unit that owns CSRs. Each unit applies its own write rules
  (WARL fields, read-only bits ignored). A trapping CSR instruction broadcasts nothing.

Legality (``illegal_o``, only while ``rd_req_i.re``); the access is illegal when any of these holds:

* no one implements the number: neither ``od_csr`` nor any ``unit_rsp_i[k].hit`` (so
  unimplemented, reserved custom and not-yet-built units' numbers are illegal, and a unit's
  numbers become legal when it is connected);
* user mode and number bits [9:8] not ``00``;
* ``rd_we_i`` and number bits [11:10] = ``11`` (read-only);
* user mode, a counter shadow (0xC00 to 0xC1F, 0xC80 to 0xC9F) and the ``mcounteren`` bit of
  the counter is 0 (bits 10 to 31 do not exist and read 0, so hpmcounter10..31 are illegal in
  user mode).

Read merge: ``rdata_o`` is the OR of ``od_csr``'s own read data and ``unit_rsp_i[k].rdata``
masked with ``unit_rsp_i[k].hit``; at most one responder may hit (asserted). The number of
responders is the parameter ``NumRsp``; adding a unit means connecting one more array element.
Units decode ``rd_req_i.addr`` combinationally and answer ``hit`` for every number they own,
independent of ``re``.

od_csr
------

Parameters: ``Cfg``; ``csr_rd_req_t``, ``csr_rd_rsp_t``, ``csr_wr_t`` (type parameters, defaults
the od_pkg CSR bus structs); ``NumRsp`` (number of other CSR-owning units, at least 1).

Ports:

=====================  ====  ==================================  ===============================
port                   dir   type                                meaning
=====================  ====  ==================================  ===============================
``clk_i``              in    ``logic``                           clock
``rst_ni``             in    ``logic``                           reset
**static**
``hart_id_i``          in    ``word_t``                          hart ID, sampled in the first
                                                                 cycle after reset (mhartid)
**E1 read**
``rd_req_i``           in    ``csr_rd_req_t``                    read request
``rd_we_i``            in    ``logic``                           the instruction also writes
``unit_rsp_i``         in    ``csr_rd_rsp_t [NumRsp-1:0]``       answers of the other units
``rdata_o``            out   ``word_t``                          merged read data
``illegal_o``          out   ``logic``                           the access is illegal
**W write**
``wr_i``               in    ``csr_wr_t``                        write broadcast
**trap update (od_trap, W)**
------------------------------------------------------------------------------------------------
``trap_enter_i``       in    ``logic``                           exception entry
``trap_mcause_i``      in    ``word_t``                          new mcause
``trap_mepc_i``        in    ``word_t``                          new mepc
``trap_mtval_i``       in    ``word_t``                          new mtval
``trap_mret_i``        in    ``logic``                           MRET
**counters**
``instret_inc_i``      in    ``logic [1:0]``                     instructions retiring (0..2)
``hpm_event_i``        in    ``logic [NUM_HPM-1:0]``             event pulses, index HPM_*
**interrupt pending (interrupt controller)**
------------------------------------------------------------------------------------------------
``irq_software_i``     in    ``logic``                           mip.MSIP
``irq_timer_i``        in    ``logic``                           mip.MTIP
``irq_external_i``     in    ``logic``                           mip.MEIP
**state**
``priv_o``             out   ``logic [1:0]``                     current privilege
``mstatus_mie_o``      out   ``logic``                           mstatus.MIE
``mtvec_o``            out   ``word_t``                          trap entry address (BASE)
``mepc_o``             out   ``word_t``                          return address
``irq_wake_o``         out   ``logic``                           ``(mip & mie) != 0`` (WFI wake)
``static_pred_o``      out   ``logic``                           odcfg[0]: static prediction
=====================  ====  ==================================  ===============================

``NUM_HPM`` is ``od_isa_pkg::NUM_HPM`` (7: mhpmcounter3..9).

Implemented registers (others of the registers page are owned by other units):

=====================  =================================================================  =======
CSR                    implementation                                                     reset
=====================  =================================================================  =======
mstatus                MIE [3], MPIE [7], MPP [12:11], FS [14:13], SD [31] (fpu page);    MPP=11
                       MPP writes 01/10 become 00
mstatush               reads 0, writes ignored                                            \-
misa                   MXL 1, C, F, I, M, U, X; writes ignored                            \-
mie                    MSIE [3], MTIE [7], MEIE [11]                                      0
mip                    MSIP, MTIP, MEIP from the inputs; writes ignored                   \-
mtvec                  BASE [31:2], MODE reads 0                                          0
mscratch               32 bits                                                            0
mepc                   [31:1], bit 0 reads 0                                              0
mcause                 [31] and [6:0] (interrupt codes are 16 + ID)                       0
mtval                  32 bits                                                            0
mcounteren             CY [0], IR [2], HPM3..9 [9:3]                                      0
mcountinhibit          CY [0], IR [2], HPM3..9 [9:3]                                      0
mcycle(h)              64 bits, +1 per cycle unless inhibited                             0
minstret(h)            64 bits, + ``instret_inc_i`` unless inhibited                       0
mhpmcounter3..9(h)     64 bits, + ``hpm_event_i[i-3]`` unless inhibited                    0
mhpmcounter10..31(h)   read 0, writes ignored                                             \-
mhpmevent3..31         3..9 read their index, 10..31 read 0; writes ignored                \-
cycle, instret,        read-only shadows of the machine counters (0xC00..0xC1F,           \-
hpmcounter3..31(h)     0xC80..0xC9F); time/timeh are not implemented (illegal)
mvendorid, marchid,    0, 0, 0, sampled hart ID, 0                                        \-
mimpid, mhartid,
mconfigptr
odcfg (0x7C0)          [0] static prediction, output ``static_pred_o``                     0
=====================  =================================================================  =======

Implemented by other units through ``unit_rsp_i``: fflags/frm/fcsr (the FPU), odlevel,
odthresh, odssctl, odvtab, odssidx, odssdata (``od_trap``), and the DSP state of the registers
page (0x800 to 0x8FF: branch file, LSU, MAC unit, hardware loops). pmpcfg0..15 and pmpaddr0..63 are
answered by ``od_pmp`` (``unit_rsp_i[6]`` of ``od_core``; ``unit_rsp_i[4]`` is ``od_trap``'s
interrupt and shadow-stack CSRs, ``unit_rsp_i[5]`` the FPU's; doc/pmp.rst).

Counters. The write of a counter half by a CSR instruction wins over the increment of the same
cycle (the other half keeps counting consistently: a write of the low half replaces the low word,
the high word keeps its value). Increments are 64-bit incrementers on registered inputs;
``instret_inc_i`` and ``hpm_event_i`` must come from registers of the producing units.

Trap update. ``trap_enter_i``: mepc, mcause, mtval from the inputs; MPIE <- MIE, MIE <- 0,
MPP <- privilege, privilege <- M. ``trap_mret_i``: privilege <- MPP, MIE <- MPIE, MPIE <- 1,
MPP <- U. A trap update never coincides with a CSR write (the CSR instruction is alone in W and a
trapping one writes nothing); if it did, the trap update would win (asserted).

Timing: the read path is the 12-bit number decode (registered in E1) into a one-hot read mux and
the OR merge; legality is a few gates after the unit hit decode. Neither depends on forwarded
operands.

od_trap
-------

Parameters: ``Cfg``; ``trap_req_t`` (default ``od_pkg::od_trap_req_t``), ``redirect_t``
(default ``od_pkg::od_redirect_t``).

Ports:

=====================  ====  ==================  ==================================================
port                   dir   type                meaning
=====================  ====  ==================  ==================================================
``clk_i``              in    ``logic``           clock
``rst_ni``             in    ``logic``           reset
**W stage**
``trap_req_i``         in    ``trap_req_t``      ``exc`` and ``mret`` are events of the cycle in
                                                 which the instruction leaves W; ``wfi`` is a level
                                                 while a WFI is in W
``refetch_i``          in    ``logic``           FENCE.I (or another refetching serializing
                                                 instruction) leaves W: refetch from
                                                 ``refetch_pc_i``
``refetch_pc_i``       in    ``word_t``          PC of the next instruction
**CSR state (od_csr)**
---------------------------------------------------------------------------------------------------
``priv_i``             in    ``logic [1:0]``     current privilege
``mtvec_i``            in    ``word_t``          exception entry address
``mepc_i``             in    ``word_t``          return address
``irq_wake_i``         in    ``logic``           an enabled interrupt is pending or a debug
                                                 halt is requested (WFI wake)
**update to od_csr**
``trap_enter_o``       out   ``logic``           exception entry this cycle
``trap_mcause_o``      out   ``word_t``          mcause value
``trap_mepc_o``        out   ``word_t``          mepc value (``trap_req_i.pc``)
``trap_mtval_o``       out   ``word_t``          mtval value (``trap_req_i.tval``)
``trap_mret_o``        out   ``logic``           MRET this cycle
**pipeline**
``flush_o``            out   ``logic``           kill every instruction younger than the one in
                                                 W (the younger W slot, E2, E1, D, fetch)
``redirect_o``         out   ``redirect_t``      registered trap/return/refetch redirect to F1
``wfi_stall_o``        out   ``logic``           hold W: a WFI waits for ``irq_wake_i``
``sleep_o``            out   ``logic``           registered: the core sleeps in WFI (status)
=====================  ====  ==================  ==================================================

Behaviour in the W cycle (priority exception > MRET > refetch; at most one is expected):

* ``exc``: ``trap_enter_o``, ``mcause = {0, cause}``; for ECALL the cause follows the current
  privilege (``od_core`` may report code 8 or 11, ``od_trap`` gives 8 in user and 11 in machine
  mode); ``mepc = pc``, ``mtval = tval``; redirect ``REDIR_TRAP`` to ``mtvec`` (BASE; ``od_csr``
  reads MODE as 0).
* ``mret``: ``trap_mret_o``; redirect ``REDIR_XRET`` to ``mepc``. MRET in user mode is illegal
  and reaches W as an exception (decode uses ``priv_o``).
* ``refetch_i``: redirect ``REDIR_FENCEI`` to ``refetch_pc_i``. Refetching instructions:
  FENCE.I, a predicted-taken non-branch, the loop refetches of ``od_hwloop`` and every committed
  write of a PMP CSR (doc/pmp.rst, ordering), whose younger instructions were fetched and
  checked with the old PMP state.
* ``flush_o`` is combinational in the same cycle (from W-stage registers), so nothing younger
  advances into W; the redirect is registered and valid for one cycle in the next cycle, with
  priority over the E1 mispredict redirect at F1.
* ``wfi``: ``wfi_stall_o = wfi & ~irq_wake_i``; ``od_core`` then holds W and everything behind
  it. When an enabled interrupt becomes pending (globally enabled or not) the WFI retires.
  ``sleep_o`` is the stall registered.

The interrupt sequences, the shadow stack and the priority levels are specified in the
sections below; PMP (``od_pmp``) answers its CSRs through ``unit_rsp_i`` and reports its faults as
ordinary access-fault exceptions in ``trap_req_i`` (instruction access fault from D, load and
store access faults from the LSU's E2 response). The TCM ECC (doc/tcm.rst, ECC) uses the same
two causes: an uncorrectable word read by a core load is a precise load access fault (cause 5,
``mtval`` the load's access address, decided in E2 with the PMP and bus-error faults); an
uncorrectable fetch word is a fault word of fetch, an instruction access fault (cause 1,
``mtval`` the PC) when the instruction that holds it reaches W and would commit. The
uncorrectable base word of a core partial store is imprecise: it raises the ECCUE interrupt
source (``N+4``), the store has committed. The privilege of the PMP data checks is
``priv_o``; it changes only at an exception entry, MRET, an interrupt entry's push and an
interrupt return, each of which flushes every younger instruction and redirects fetch, so each
access is checked with the privilege of its own instruction. The fetch check follows the fetch
privilege rule of doc/pmp.rst (Privilege): fetches started by a ``REDIR_TRAP`` or
``REDIR_VECTOR`` redirect and their successors, the handler redirect of a vector read included,
are checked as machine mode until the next redirect of another cause, because an interrupt entry
switches ``priv_o`` only at its push, after the vector read and possibly after the handler's
first fetch; a ``REDIR_XRET`` target is fetched at the privilege being returned to (``priv_o``
switches at the W edge that registers the redirect). The vector-table read is not checked.
A committed PMP CSR write during an interrupt entry is a refetch at W and, like any refetch in
ENTRY, registers the vector again.

Interrupt entry and return
--------------------------

This section is the specification of the interrupt sequences of the core. The controller's side
(candidate, ``irq_req_o``, claim, complete) is on the interrupt-controller page; this page fixes
the core's side, and the reference model, the tests and the RTL follow it.

Architectural rules
~~~~~~~~~~~~~~~~~~~

* An interrupt is taken between two instructions: every instruction older than the interrupt
  point has committed and none younger has. The *return PC* is the PC of the next instruction in
  program order after the last committed one (for a loop-end instruction whose back edge was
  taken, the loop start).
* Interrupt entry (source ``ID`` with effective priority ``P``): a shadow-stack entry is pushed
  holding the return PC, ``mepc``, ``mcause``, ``odlevel``, the privilege, ``mstatus.MPIE`` and
  ``MPP``, ``odssctl.EXC`` and the DSP context (``od_ss_ctx_t``: both loops' start, end and count,
  the loop-buffer lock mode, the static flags, the z, s and v flags of x1..x31, the four
  accumulators and their V flags). Then: ``mepc`` <- return PC; ``mcause`` <- ``{1, 0..0,
  16 + ID}`` (interrupt bit 31, a 7-bit code ``IRQ_CAUSE_BASE + ID``); ``mstatus.MPP`` <- the
  privilege; ``mstatus.MPIE`` <- 1; ``mstatus.MIE`` stays 1; privilege <- M; ``odssctl.EXC`` <- 0;
  ``odlevel`` <- ``P``; both loop counts <- 0 (the handler starts with both hardware loops
  inactive); loop-buffer lock mode <- 0. Execution continues at the handler address, the word at
  ``odvtab + 4 * ID``. Accumulators, flags and loop start/end registers keep their values (they
  are saved, not cleared). Integer and FP registers are not saved: a handler saves those it uses.
* Legality: an entry is legal only when ``mstatus.MIE`` = 1, the ``mie`` bit of the source's
  class is 1, ``P > odlevel`` and ``P > odthresh``, all as committed before the interrupt point.
  Which source is taken and when is the controller's decision (its page); the core adds no rule.
* Interrupt return: an MRET with ``odssctl.EXC`` = 0 and at least one hardware entry pops the top
  entry: PC <- its return PC; ``mepc``, ``mcause``, ``odlevel``, privilege, ``mstatus.MPIE``,
  ``MPP`` and ``odssctl.EXC`` <- the saved values; ``mstatus.MIE`` <- 1; the DSP context <- the
  saved context; the source of the entry completes (leaves service).
* Tail-chaining: at an interrupt return, when the controller's candidate is valid, its class is
  enabled in ``mie`` and its priority ``Q`` is above the saved level of the top entry and above
  ``odthresh``, the return does not pop: the returning source completes, the candidate ``ID2`` is
  entered into the same entry (its ID field becomes ``ID2``; everything else it holds stays),
  ``mcause`` <- ``16 + ID2``, ``odlevel`` <- ``Q``, both loop counts and the lock mode <- 0, and
  execution continues at the word at ``odvtab + 4 * ID2``. ``mepc``, the privilege, ``MPIE``,
  ``MPP`` and ``EXC`` are not changed. The chained source is the newest best candidate until the
  chained vector word is read (late arrival into a chain, below).
* Late arrival: an entry is *provisional* from its take until the handler's first instruction
  is in E2, a tail chain from its MRET until the chained vector word is read. While it is
  provisional, a request of another source whose priority is above the entered (or chained)
  one replaces it: the new source is entered instead, into the same interrupt point and the same
  shadow-stack entry (the entry's saved context is the interrupted context in both cases; its ID
  field, ``mcause`` and ``odlevel`` become the new source's), and no instruction of the replaced
  source's handler commits. The replaced source stays pending and unclaimed. A source is claimed
  (becomes in service) only when its sequence is no longer provisional.
* Exceptions: every exception entry (including causes 24 and 25) sets ``odssctl.EXC``; an MRET
  with ``EXC`` = 1 is an exception return (standard MRET: PC <- ``mepc``, privilege <- ``MPP``,
  ``MIE`` <- ``MPIE``, ``MPIE`` <- 1, ``MPP`` <- U) and clears ``EXC``. An MRET with ``EXC`` = 0
  and no hardware and no spilled entry is a standard MRET (used to start user code).
* Overflow: an entry that finds the hardware stack full (``Cfg.shadow_depth`` entries) is not
  made; instead the shadow-stack overflow exception is taken at the same interrupt point: cause
  24, ``mepc`` <- return PC, ``mtval`` <- ``ID``, the usual exception effects, the source stays
  pending and unclaimed. Its handler spills the oldest entry (below) and returns with MRET; the
  interrupt is then taken again. Like every exception, the overflow trap overwrites ``mepc``,
  ``mcause``, ``mtval`` and ``mstatus.MPP``/``MPIE`` of the context it interrupts, and the entry
  taken after the spill saves those overwritten values: a handler that reads its own ``mcause``
  or ``mepc`` reads them before it can be preempted (before its first instruction that can be
  interrupted, or with ``odthresh`` raised), since after a nested return it may read cause 24.
* Underflow: an MRET with ``EXC`` = 0, no hardware entry and at least one spilled entry raises
  the shadow-stack underflow exception instead of returning: cause 25, ``mepc`` <- the PC of the
  MRET, ``mtval`` <- 0. Its handler fills one entry and returns to the MRET, which then pops.
* Handlers run in machine mode with ``mstatus.MIE`` = 1: a request above ``odlevel`` that comes
  too late to replace the entered source preempts (nests). After an entry the nested interrupt
  point follows the handler's first instruction (the instructions of the handler that are in E2
  or W at the take commit first; the nested take does not wait for them to commit). After a tail
  chain whose vector word has been read the nested interrupt point may precede the chained
  handler's first instruction: the return PC is then the chained handler's address. Software
  masks preemption by raising ``odthresh`` or ``odlevel``, or by clearing ``mstatus.MIE``.
* The vector table is in the ITCM: ``odvtab`` keeps only the ITCM offset bits above bit 8 (WARL;
  the bits above the ITCM size read as the ITCM base, bits [8:0] read 0); reset value the ITCM
  base. A store to the table is seen by the vector read only after a FENCE (the vector read does
  not search the store buffer).

Retire record
~~~~~~~~~~~~~

The entry is reported on the first instruction that leaves W after it (the handler's first,
committed, predicated off or trapping): ``intr_before`` = 1, ``intr_id``, ``intr_prio`` (the
priority written to ``odlevel``; after late arrivals the source finally entered, a replaced
source is not reported); for an overflow trap also ``intr_ovf`` = 1 (``intr_id`` and
``intr_prio`` of the source whose entry was refused; the record's PC is ``mtvec``). A tail chain
is reported on the MRET itself: ``tail_chain`` = 1 with ``intr_id`` and ``intr_prio`` of the
chained source (after late arrivals into the chain, the source finally chained); that MRET's
``next_pc`` is the chained handler's address. The MRET's record leaves when the final chained
vector word is known, before any later record. A nested entry taken after a chain before the
chained handler's first instruction is reported on the nested handler's first record as any
entry; its return PC is the MRET's ``next_pc``. Each record carries at most one entry: the
design never makes two entries without an instruction leaving W between them (a late arrival
replaces, it does not nest). The reference model performs the entry (or the chain) from these
fields, checks its legality against its own state,
and compares every retired instruction as usual.

The trap sequencer (od_trap_seq)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

States: ``IDLE``, ``ENTRY`` (from the take to the push), ``OVF`` (overflow: from the take to the
exception entry), ``FIRST`` (from the push, the chain or the overflow entry until the first
instruction after it leaves W). Flags beside the state: ``prov`` (the sequence is provisional:
late arrival allowed), ``chain`` (``FIRST`` was entered by a tail chain), the pending mark
(``mk``, with its own ID, priority and ``ovf``) and ``hold`` (issue hold of the cycle after a
late arrival in ``FIRST``).

Take, cycle ``c``, all of: ``irq_req_i`` (controller), ``mstatus.MIE``, the state allows it, no
W event this cycle (exception, MRET, refetch: the W-stage decode that forms ``flush_o``), no
serializing instruction in E2 or W (``serial_e2w_i``, from stage registers; so CSR writes to
``mie``, ``mstatus``, ``odlevel`` and ``odthresh`` act before any take that follows them, and a
WFI first retires). The state allows a take in ``IDLE``; in ``FIRST`` after an entry (not after
an overflow entry) when E2 or W holds an instruction (``e2_any_i`` or ``w_any_i``: the handler's
first instructions, which become the old instructions); in ``FIRST`` after a chain when ``prov``
is 0 (the chained vector word has been read). In the take cycle ``irq_kill_o`` kills D and E1:
D issues nothing, E1's instructions do not enter E2, the divider (and the FP divider) is
cancelled, E1's mispredict redirect and predictor update are suppressed, the LSU's and MAC's E1
requests are dropped. E2 and W proceed normally. The sequencer latches
``cand_id_i``/``cand_prio_i`` and registers either ``REDIR_VECTOR`` to ``{odvtab[31:9], ID,
2'b00}`` (state ``ENTRY``) or, when the stack is full, ``REDIR_TRAP`` to ``mtvec`` (state
``OVF``). It also records which of E2 and W hold instructions (the *old* instructions); ``old``
tracking follows the stage advance, and the *drain* is complete in the first cycle in which
neither E2 nor W holds an old instruction. A take in ``FIRST`` keeps the pending mark: the first
old instruction to leave W carries the earlier entry's mark (its ID and priority, not the new
take's).

Late arrival, cycle ``l``, all of: ``irq_req_i``, ``mstatus.MIE``, no exception at W,
``cand_id_i`` different from the latched ID and ``cand_prio_i`` above the latched priority, and
the sequence provisional: state ``ENTRY`` (any cycle from the one after the take to ``p``
inclusive), or state ``FIRST`` with ``prov`` = 1 and neither E2 nor W holding an instruction
(after a chain this always holds while ``prov`` is 1). The sequencer re-latches the candidate and registers ``REDIR_VECTOR`` to its
vector; ``vec_done`` is forgotten. By the cycle:

* in ``ENTRY`` before ``p``: nothing else (the push has not happened);
* in ``p`` (``push_o``): the push writes the new ID, and ``odlevel`` and ``mcause`` of the entry
  take the new source's priority and cause;
* in ``FIRST`` (after the push or after a chain): the replacement update, which is the chain's
  update without a complete: the top entry's ID <- the new ID, ``odlevel`` <- its priority,
  ``mcause`` <- ``16 + ID`` (``irq_chain_o``), at the end of ``l``; ``irq_kill_o`` kills D and E1
  as for a take (the replaced handler's instructions, a divide cancelled); ``issue_hold_o`` is 1
  in ``l + 1``. No context is cleared (nothing has committed since the push or the chain).

``ENTRY``:

* late arrival as above;
* an exception at W (an old instruction faults) cancels the entry: back to ``IDLE``, nothing is
  pushed or claimed; its ``REDIR_TRAP`` supersedes the vector fetch;
* push, cycle ``p``: the first cycle with the drain complete and ``vec_done`` seen (registered
  state only): the entry is written from ``ctx_i`` and the CSR state, the CSR updates of the
  entry take effect at the end of ``p`` (``mepc``, ``mcause``, ``odlevel``, ``MPP``, ``MPIE``,
  privilege, ``EXC``), ``ctx_clear_o`` clears the loop counts and the lock mode. Then ``FIRST``
  with ``prov`` = 1, ``chain`` = 0 and the mark pending. The push does not claim.
* ``issue_hold_o`` is 1 from the take to ``p`` inclusive: D issues nothing before the push, so
  the handler's first instruction is decoded in machine mode and reads the cleared loop state.

``OVF``: at the first cycle with the drain complete the overflow exception is entered (CSR update
as an exception with cause 24, ``mepc`` = return PC, ``mtval`` = ID); an exception at W before
cancels it. ``issue_hold_o`` as for ``ENTRY``. Then ``FIRST`` with ``prov`` = 0 and the mark
pending with ``ovf``; no late arrival and no take in this ``FIRST`` (the exception entry has
cleared ``mstatus.MIE``).

``FIRST``: back to ``IDLE`` when an instruction leaves W. Late arrival and take as above.
``prov`` ends:

* after an entry, in the first cycle in which E2 holds an instruction (the handler's first has
  left E1 and can no longer be killed by a late arrival): ``claim_o`` (a register) claims the
  latched ID in the next cycle;
* after a chain, in the cycle in which fetch reads the vector word (``vec_done_i``) without a late
  arrival in that cycle: ``claim_o`` claims the chained ID in the next cycle.

The pending mark: the next instruction to leave W is marked in the retire record
(``intr_mark_o`` with the mark's ID, priority and ``ovf``); the mark is set at ``p`` and at the
overflow entry, follows a late arrival in ``p`` or ``FIRST``, and is cleared when an instruction
leaves W (in ``FIRST`` or, after a take in ``FIRST``, in ``ENTRY`` or ``OVF``). A push or an
overflow entry never finds the mark pending (asserted): a take in ``FIRST`` after an entry
needs an instruction in E2 or W, and that instruction leaves W before the drain completes.

Architectural next PC after a chain: ``arch_pc`` is loaded with the handler address (``vec_pc_i``)
in a ``FIRST`` cycle after a chain with the handler redirect (``vec_valid_i``), so a take in that
``FIRST`` before the chained handler's first instruction returns to the chained handler.

Return, in the W cycle of an MRET with ``EXC`` = 0 and a hardware entry: the chain test uses
``cand_*_i``, the top entry's saved level, ``odthresh`` and the ``mie`` bits (all registers).
Pop: the CSR restore and ``ctx_restore_o`` with the entry's context take effect at the end of the
cycle, ``REDIR_XRET`` to the return PC, ``complete_o`` (register) with the entry's ID in the next
cycle. Chain: ``REDIR_VECTOR`` to the chained vector, ``mcause``/``odlevel``/entry ID updated and
``ctx_clear_o`` at the end of the cycle, ``complete_o`` of the old ID in the next cycle, state
``FIRST`` with ``chain`` = 1 and ``prov`` = 1 at once; the candidate is latched (ID and
priority). The chained ID is claimed when ``prov`` ends. The ``retire`` record of the MRET
carries ``tail_chain`` (``mret_chain_o``), and ``od_core`` holds it until the handler redirect
of the final vector read (``vec_valid``): its ``intr_id`` and ``intr_prio`` are those of
``intr_id_o``/``intr_prio_o`` in that cycle (the latched, final chained source), its ``next_pc``
the handler address. An MRET with ``EXC`` = 0, no hardware entry and a spilled entry raises
cause 25 at W through the exception path.

Timing: ``irq_kill_o`` and the late-arrival selects (the push's ID and priority in ``p``, the
replacement update) are ``irq_req_i`` and the candidate registers (a few gates from the
controller's flops) ANDed with registered state, ``e2_any_i``/``w_any_i`` (stage registers) and
the W event decode; every other sequencer output is a register or a few gates from registers.
``claim_o``, ``complete_o``, ``issue_hold_o`` stay registers.

Entry and return latency, cycle by cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every entry is counted from cycle 0, the first cycle in which the synchronized request of the
entered source reaches the controller while that source is the highest enabled pending one
above ``odlevel`` and ``odthresh``, to the first cycle in which its handler's first instruction
is valid in D. ``irq_req_o`` comes in cycle 2 (the controller's cycles 0 to 2 are on its page),
or in cycle 1 for a source that is already the candidate and rises above ``odlevel`` or
``odthresh`` by morphing: its lists below run one cycle earlier (the handler's first instruction
in D in cycle 6 after a plain entry). The bound of 12 cycles holds for every such request,
whatever sequence is in progress in the cycle of ``irq_req_o`` (cycle 2 in the lists below,
which give each case). A redirect registered in cycle ``r`` reads F1 in ``r + 1``.

Entry (no sequence in progress in cycle 2):

======  ======================================================================================
cycle   event
======  ======================================================================================
0, 1    controller stages A and B
2       ``irq_req_o``: take, D and E1 killed, ``REDIR_VECTOR`` registered (cycle ``c``)
3       F1 reads the ITCM line of the vector; E2's old instruction is in W and commits
4       F2 selects the vector word (``vec_done``) and registers the handler redirect; drain
        complete (the old instructions left W at the end of cycle 3)
5       push (``p``); F1 reads the handler's first line
6       F2: the line enters the fetch queue
7       the handler's first instruction is valid in D (issues in cycle 7: ``p`` < 7)
8, 9    E1; E2: the entry is no longer provisional
10      claim
======  ======================================================================================

Entry during another entry (state ``ENTRY`` in cycle 2, the other entry's push cycle
included): late arrival.

======  ======================================================================================
cycle   event
======  ======================================================================================
2       late arrival: the candidate re-latched, ``REDIR_VECTOR`` registered; when cycle 2 is the
        other entry's ``p``, its push writes this source's ID, priority and cause
3       F1 reads the vector line
4       F2: vector word, handler redirect
5       push, unless it happened in 2 (the other entry's old instructions left W by then: they
        were in E2 or W before cycle 2); F1 reads the handler's first line
6       F2
7       the handler's first instruction is valid in D
======  ======================================================================================

Entry in the first cycles of a handler (state ``FIRST`` after an entry in cycle 2):

======  ======================================================================================
cycle   event
======  ======================================================================================
2       the handler's first instruction is not yet in E2 (it is in D or E1, or not fetched):
        late arrival with the replacement update (top entry's ID, ``odlevel``, ``mcause``), D
        and E1 killed, ``REDIR_VECTOR`` registered. Otherwise (instructions of the handler in
        E2 or W): take in ``FIRST``, they are the old instructions and commit in 2 and 3 (the
        first to leave W carries the other entry's mark)
3       F1 reads the vector line (``issue_hold_o`` after a late arrival)
4       F2: vector word, handler redirect; drain complete after a take
5       push after a take (none after a replacement); F1 reads the handler's first line
6       F2
7       the handler's first instruction is valid in D
======  ======================================================================================

Entry during a return (an MRET of the interrupted handler in the pipeline in cycle 2):

======  ======================================================================================
cycle   event
======  ======================================================================================
2       MRET in D or E1: take, the MRET is killed (it is executed again after the new
        handler); then as the entry table: D in 7. MRET in W: its chain test sees this
        candidate and chains to it, ``REDIR_VECTOR`` registered; then as the chain table
        below from its cycle 3: D in 7. MRET in E2 (serializing, no take): nothing
3       MRET in E2 in 2: it is in W and chains to this candidate (``REDIR_VECTOR``), or, when it
        is itself the first instruction of its handler (state ``FIRST``: no chain), pops
4       chain: F1 reads the vector line. Pop: take in ``IDLE``
5..8    chain: F2 in 5, handler F1 in 6, F2 in 7, D in 8. Pop: as the entry table shifted by
        two cycles, D in 9
======  ======================================================================================

Entry during a tail chain (a chaining MRET left W in cycle ``t`` < 2, to another source):

======  ======================================================================================
cycle   event
======  ======================================================================================
2       ``t + 2`` or earlier (the chain's vector word not read before cycle 2): late arrival
        into the chain, replacement update, ``REDIR_VECTOR`` registered; the MRET's record will
        carry this source. Later: take in ``FIRST`` after the chain (return PC the chained
        handler's address, or after the chained handler's instructions in E2 and W, which
        commit as old instructions)
3       F1 reads the vector line
4       F2: vector word, handler redirect
5       push after a take; F1 reads the handler's first line
6       F2
7       the handler's first instruction is valid in D
======  ======================================================================================

Seven cycles nominal in every case but the two of an MRET in E2 in cycle 2 (8 when it chains,
9 when it pops); the bound is 12. The variations of the worst case, each counted once: a
data-side ITCM load in E2 at the take holds the ITCM bank in cycle 3 (+1; not after an MRET,
which leaves the pipeline empty); store-buffer drains to the ITCM at the vector and handler reads
(+2 at most); a handler whose first instruction is 32-bit and starts in the last halfword of a
line (+1 until fetch reads both lines of a redirect); a serializing instruction in E2 or W in
cycle 2 defers the take until it has left W (+2 at most; the MRET of the return table is one);
a divide in E1 is cancelled (no cycle); a MAC in E2 commits during the drain (no cycle); a loop
end in E2 or W commits during the drain (no cycle); a corrected ECC error in the vector or
handler line or in a load in E2 (no cycle: the correction is in line, doc/tcm.rst, ECC; the
scrub write-back of the corrected line is a held word of the ITCM bank and is one of the drain
variations above, it adds no cycle of its own). So 12 at most (9 + 2 + 1 for the popping
MRET, 7 + 2 + 2 + 1 for a serializing instruction). A drain held by an access to AXI space is
outside the bound; so is a request that arrives while the stack is full (the overflow trap is
taken, its handler runs with ``mstatus.MIE`` = 0) and a request masked by a debug halt.

Return, from the cycle the MRET issues (leaves D) to the first cycle in which the instruction at
the return PC is valid in D: MRET in E1 (1), E2 (2), W with the pop (3), ``REDIR_XRET`` in F1
(4), F2 (5), D (6). Six cycles nominal; the bound is 8. A tail chain reaches the chained
handler's first instruction in D in cycle 8 (vector read in 4 and 5). The figures are for a return target
in the ITCM or in a locked way of the instruction cache; a return to uncached or non-cacheable
code reads its first line on AXI and is outside the bound (doc/icache.rst, Interrupt bound).

A take is allowed from the cycle after the MRET left W (a source that becomes the candidate too
late to be chained): it cuts the return, the entry's return PC is the MRET's target, which
reaches D only after that handler returns; the return bound does not apply to a cut return. A
chain whose source is replaced by a late arrival, or a chained handler preempted before its
first instruction, is a cut return too: the entry bound of the new source applies instead.

Shadow stack (od_shadow_stack)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``Cfg.shadow_depth`` entries (4 in npu-control, 2 in sensor-hub) in flops, organised as a
circular buffer with a top index and a count; push writes above the top, pop reads the top,
spill removes the oldest (bottom), fill inserts below the bottom. One push, pop, ID update, spill
or fill per cycle. Each entry holds the 21 words of the window below.

CSRs (machine mode only; all reset 0 except as stated):

==========  ============================================================================
CSR         content
==========  ============================================================================
odlevel     [3:0] current level; written by CSR instructions, entry, chain and return
odthresh    [3:0] threshold
odssctl     [3:0] hardware entries in use (RO); [7:4] ``Cfg.shadow_depth`` (RO); [15:8]
            entries spilled to software (RO, saturating at 255); [16] ``EXC`` (RW: set by
            every exception entry, cleared by its MRET; software that nests exceptions saves
            and restores it); [24] write 1: SPILL, remove the oldest hardware entry (ignored
            when none) and add one to the spilled count; [25] write 1: FILL, insert the
            staging entry as the oldest (ignored when full) and subtract one from the spilled
            count (not below 0). [24], [25] read 0. A write with both set does nothing.
odvtab      vector-table base, WARL as above; reset ``Cfg.itcm_base``
odssidx     [4:0] window word index (RW)
odssdata    read: word ``odssidx`` of the oldest hardware entry (0 when there is none or the
            index is above 20); write: word ``odssidx`` of the staging entry
==========  ============================================================================

Entry words (``od_isa_pkg::SSW_*``): 0 return PC; 1 ``mepc``; 2 ``mcause``; 3 status: [6:0] ID,
[11:8] level, [13:12] privilege, [14] ``MPIE``, [16:15] ``MPP``, [17] ``EXC``, [18] lock mode,
[23:20] accumulator V flags, [31:24] static flags (other bits 0); 4..9 lp0start, lp0end,
lp0count, lp1start, lp1end, lp1count; 10, 11, 12: the v, z and s flags of x1..x31 (bit ``i``
for x[i], bit 0 is 0); 13 + 2i, 14 + 2i: accumulator ``i`` bits [31:0] and [39:32] (in [7:0]).
All the saved values are those of the interrupted context (before the entry's own updates).

Spill (overflow handler, cause 24): for ``i`` in 0..20, write ``odssidx``, read ``odssdata``
and store the word on a software stack; then write SPILL; MRET. Fill (underflow handler, cause
25): load the 21 words of the most recently spilled entry, write each through ``odssidx`` and
``odssdata``, write FILL, MRET. ``sw/`` ships both handlers (``od_ss_spill``/``od_ss_fill``).

Core hooks
~~~~~~~~~~

Ports added to ``od_trap`` (beside the ones above), all ``od_core`` connections:

=======================  ====  ===================  ===============================================
port                     dir   type                 meaning
=======================  ====  ===================  ===============================================
``irq_req_i``            in    ``logic``            controller request (``irq_req_o``), masked
                                                     by ``od_core`` while debug masks interrupts
``cand_valid_i``         in    ``logic``            controller candidate (registered), masked
                                                     the same way (no tail chain)
``cand_id_i``            in    ``irq_id_t``
``cand_prio_i``          in    ``irq_prio_t``
``claim_o``              out   ``logic``            claim of ``claim_id_o`` (register)
``claim_id_o``           out   ``irq_id_t``
``complete_o``           out   ``logic``            complete of ``complete_id_o`` (register)
``complete_id_o``        out   ``irq_id_t``
``level_o``              out   ``irq_prio_t``       ``odlevel`` (register)
``thresh_o``             out   ``irq_prio_t``       ``odthresh`` (register)
``serial_e2w_i``         in    ``logic``            a serializing instruction in E2 or W
``e2_any_i``             in    ``logic``            E2 holds an instruction (either slot)
``w_any_i``              in    ``logic``            W holds an instruction
``e2_adv_i``             in    ``logic``            E2 advances this cycle (not held)
``w_adv_i``              in    ``logic``            W advances this cycle (not held)
``w_retire_i``           in    ``logic``            an instruction leaves W (any outcome)
``w_next_pc_i``          in    ``word_t``           next PC after the youngest leaving W
``pc_wr_i``              in    ``logic``            debug: load ``arch_pc`` (lowest priority)
``pc_wr_pc_i``           in    ``word_t``           its value (the debug PC)
``dbg_resume_i``         in    ``logic``            a debug halt ends: register a ``REDIR_DEBUG``
                                                     redirect to ``pc_wr_pc_i`` (alone, asserted)
``vec_done_i``           in    ``logic``            fetch read the vector word (F2)
``vec_valid_i``          in    ``logic``            handler redirect of a vector read (F1 source,
                                                    not superseded)
``vec_pc_i``             in    ``word_t``           its address (held register of fetch)
``irq_kill_o``           out   ``logic``            take or late arrival in ``FIRST``: kill D
                                                    and E1 this cycle
``issue_hold_o``         out   ``logic``            D must not issue
``intr_mark_o``          out   ``logic``            mark the next record leaving W
``intr_ovf_o``           out   ``logic``            ... as an overflow trap
``intr_id_o``            out   ``irq_id_t``         ... with this ID and priority
``intr_prio_o``          out   ``irq_prio_t``
``mret_chain_o``         out   ``logic``            the MRET in W chains (record field)
``ctx_i``                in    ``od_ss_ctx_t``      committed DSP context of the units
``ctx_restore_o``        out   ``logic``            load ``ctx_o`` at the end of this cycle
``ctx_o``                out   ``od_ss_ctx_t``      context to restore
``ctx_clear_o``          out   ``logic``            clear both loop counts and the lock mode
=======================  ====  ===================  ===============================================

``od_csr`` gains the interrupt entry/return update (``mepc``, ``mcause`` with a 7-bit code,
``MPP``, ``MPIE``, privilege; ``MIE`` <- 1 on a return), ``odssctl.EXC``, and the ``mie`` bits as
outputs for the controller; ``od_trap`` owns ``odlevel``, ``odthresh``, ``odvtab``, ``odssctl``,
``odssidx`` and ``odssdata`` through a ``unit_rsp_i`` element. ``od_hwloop``, ``od_branch_file``
and ``od_mac`` each give their part of ``od_ss_ctx_t`` (committed state) and take the restore
(and, for ``od_hwloop``, the clear) at the end of the cycle it is asserted, a cycle in which no
instruction commits. On ``REDIR_VECTOR`` the fetch-side loop state is disarmed (no back edge is
taken in the handler before its own loop setup); on ``REDIR_XRET`` it is rebuilt from the
restored committed state as for any redirect. Fetch handles ``REDIR_VECTOR`` as on the
interrupt-controller page (vector line read in F1, the word selected in F2 and registered as the
handler redirect, ``vec_done_o``; the line does not enter the fetch queue); any later registered
redirect supersedes a vector read in progress.

Sequencer implementation
~~~~~~~~~~~~~~~~~~~~~~~~

``od_trap`` is split by function into three modules, connected by name; the ports below and
above are those of ``od_trap``, which instantiates the other two:

=====================  ===========================================================================
module (instance)      content
=====================  ===========================================================================
``od_trap``            W-event decode and the exception path (cause, ``trap_*`` update, underflow
                       and overflow entries), the MRET classification (standard, pop, chain,
                       underflow), the ``irq_*`` updates to ``od_csr``, the registered redirect,
                       the architectural next PC ``arch_pc``, WFI, and the outputs
``od_trap_seq``        the sequencer: take, late arrival, old-instruction tracking, the states,
(``u_seq``)            the vector-word flag, the push and overflow-entry pulses, the latched
                       source, claim and complete
``od_trap_regs``       ``odlevel``, ``odthresh``, ``odvtab``, ``odssctl`` (``EXC``, commands),
(``u_regs``)           ``odssidx``, ``odssdata``: write decode, the level and ``EXC`` updates, the
                       E1 read answer, the push entry, and ``od_shadow_stack`` (``u_regs.u_ss``),
                       which holds the entries
=====================  ===========================================================================

The sequencer receives the W events and the MRET's pop or chain decision from ``od_trap`` and
returns the take, the state decodes (``ENTRY`` or ``OVF``, ``OVF``, ``FIRST``), the push and
overflow-entry registers and the latched source; ``od_trap_regs`` receives the updates (push,
pop, chain, exception entry, standard MRET) and the push context and returns the levels,
``EXC``, the vector-table base and the shadow stack's top entry and counts. The MRET decision
is formed in ``od_trap`` from registers of both (``EXC``, the counts, the top entry,
``odthresh``, ``FIRST``) and the candidate. Types are in ``rtl/trap/od_trap_pkg.sv``
(``od_ss_entry_t``, the word view ``ss_word``/``ss_word_write``).

Ports beside the core hooks above, all ``od_core`` connections:

=======================  ====  ===================  ===============================================
port                     dir   type                 meaning
=======================  ====  ===================  ===============================================
``mstatus_mie_i``        in    ``logic``            ``mstatus.MIE`` (take, late arrival)
``mstatus_mpie_i``       in    ``logic``            ``mstatus.MPIE`` (saved by the push)
``mstatus_mpp_i``        in    ``logic [1:0]``      ``mstatus.MPP`` (saved by the push)
``mcause_i``             in    ``word_t``           ``mcause`` (saved by the push)
``msie_i``, ``mtie_i``,  in    ``logic``            ``mie`` bits (chain test)
``meie_i``
``irq_enter_o``          out   ``logic``            to ``od_csr``: interrupt entry (cycle ``p``)
``irq_return_o``         out   ``logic``            to ``od_csr``: interrupt return (pop)
``irq_chain_o``          out   ``logic``            to ``od_csr``: chain (``mcause`` only)
``irq_mepc_o``           out   ``word_t``           ``mepc`` of the entry or return
``irq_mcause_o``         out   ``word_t``           ``mcause`` of the entry, return or chain
``irq_priv_o``,          out   ``logic [1:0]``,     privilege, ``MPIE``, ``MPP`` restored by the
``irq_mpie_o``,                ``logic``,           return
``irq_mpp_o``                  ``logic [1:0]``
``csr_rd_req_i``         in    ``csr_rd_req_t``     E1 read of the six CSRs
``csr_rd_rsp_o``         out   ``csr_rd_rsp_t``     one more ``unit_rsp_i`` element of ``od_csr``
``csr_wr_i``             in    ``csr_wr_t``         W write broadcast
``mret_ufl_o``           out   ``logic``            the MRET in W takes the underflow exception:
                                                    its record traps with cause 25, ``tval`` 0
``mret_next_pc_o``       out   ``word_t``           the MRET's next PC: ``mepc``, the popped return
                                                    PC, or for a chain the vector-table entry
                                                    address
=======================  ====  ===================  ===============================================

``od_csr`` ports for them: inputs ``irq_enter_i``, ``irq_return_i``, ``irq_chain_i``,
``irq_mepc_i``, ``irq_mcause_i``, ``irq_priv_i``, ``irq_mpie_i``, ``irq_mpp_i`` (from the
``irq_*_o`` above); outputs ``mstatus_mpie_o``, ``mstatus_mpp_o``, ``mcause_o`` (to
``od_trap``) and ``msie_o``, ``mtie_o``, ``meie_o`` (to the controller and ``od_trap``). Entry:
``mepc``, ``mcause`` from the inputs, ``MPP`` <- privilege, ``MPIE`` <- 1, ``MIE`` unchanged,
privilege <- M. Return: ``mepc``, ``mcause``, privilege, ``MPIE``, ``MPP`` from the inputs,
``MIE`` <- 1. Chain: ``mcause`` only.

``trap_req_i.pc`` must carry the PC of an MRET in W as well (``mepc`` of the underflow
exception). ``trap_mret_o`` is the standard MRET update only (exception return, or no entry and
none spilled); a pop, a chain and an underflow raise ``irq_return_o``, ``irq_chain_o`` and
``trap_enter_o``. ``od_csr`` applies the interrupt updates with the same priority as the trap
updates (over a CSR write, which never coincides, asserted). ``odssctl.EXC`` is a register of
``od_trap_regs`` only.

Registers and decisions:

* ``arch_pc``: loaded with ``w_next_pc_i`` whenever an instruction leaves W, with
  ``refetch_pc_i`` on a refetch, with ``mtvec`` on every exception entry (W, underflow, overflow),
  with ``mepc`` on a standard MRET and with the return PC on a pop. It is the return PC of a
  take in any later cycle: after a pop or a standard MRET the pipeline is empty and the next
  instruction is the MRET's target. When none of these loads it, ``pc_wr_i`` does: ``od_core``
  (``od_core_dbg``) sets it while no instruction has left W since reset (value: the boot
  address) and in the cycle a debug halt ends (value: the debug PC, which the debugger may have
  written), so a take before the next instruction leaves W returns to the right place.
* Old-instruction flags ``old_e2``/``old_w`` are loaded at the take from ``e2_any_i``,
  ``w_any_i`` and the advance signals and follow ``e2_adv_i``/``w_adv_i``; the drain is complete
  when both are 0. ``push_q`` (cycle ``p``) and ``ovf_go_q`` (overflow entry) are computed one
  cycle ahead from the next-state values, so the push, the claim, the CSR update and
  ``issue_hold_o`` (state ``ENTRY`` or ``OVF``) are registers; ``p`` is the cycle the table above
  gives.
* The MRET classification uses registers only: ``EXC``, the stack count, the spilled count; the
  chain test adds the candidate (registers of the controller), the top entry's level (a
  ``shadow_depth``:1 multiplexer of flops), ``odthresh`` and the ``mie`` bits.

Resolutions of points the sections above leave open (the reference model and the tests follow
them):

* A refetch at W during ``ENTRY`` or ``OVF`` (an old instruction that commits and requests a
  refetch: loop back edge or bad prediction) does not cancel the entry. The instruction commits,
  the younger old instructions are flushed (they are re-executed after the return: the return PC
  is the refetch PC), and the sequencer registers its redirect again (``REDIR_VECTOR``, or
  ``REDIR_TRAP`` in ``OVF``) in place of ``REDIR_FENCEI``; ``vec_done`` is forgotten.
* Late arrival needs a different ID as well as a higher priority (as on the interrupt-controller
  page): a latched source whose priority morphs up during the entry is not re-latched. The
  latched source is not claimed before its sequence stops being provisional, so it keeps
  requesting (at a priority not above ``odlevel`` after the push or chain) and its morphing
  keeps running until the claim restarts it; a second edge of an edge-triggered source before
  the claim merges with the pending one.
* A tail chain goes to ``FIRST`` at once (no instruction can leave W before the chained
  handler's first one), and ``FIRST`` after a chain marks nothing: the chain is reported on the
  MRET's record only.
* Why two ways to serve a request in ``FIRST``: after an entry a nested take with no
  instruction of the first handler committed would need two entries in one retire record, so
  until the handler's first instruction is in E2 the request replaces the entered source (no
  handler instruction has committed, the pushed entry holds the interrupted context, which is
  also the new source's); from then on the handler's first instruction commits before the
  nested interrupt point. After a chain, whose record is the MRET's, the replacement lasts only
  until the MRET's record can leave (the vector word read); a nested take before the chained
  handler's first instruction then returns to the chained handler's address.
* An MRET that is itself the first instruction after an entry or a chain (state ``FIRST``) does
  not chain: it pops (or returns as the other cases say), and a pending candidate is then taken
  as a new entry. After an entry its record already carries ``intr_before``, which cannot share
  the record's ID field with a chain.
* ``vec_done_i`` is expected only for the latest vector redirect (a redirect in F1 cancels the
  vector word selection in F2 of the same cycle).
* SPILL with no hardware entry and FILL with a full stack are ignored entirely (the spilled count
  does not change either). Handlers issue SPILL and FILL with ``csrs``: a plain write of the
  command bit alone also writes ``EXC`` = 0, and the handler's MRET would then pop instead of
  returning from the exception.
* The redirect of a take or a late arrival may be followed at once by another redirect (a late
  arrival, an exception of an old instruction), and a take may follow an MRET's redirect at once
  (the pipeline is empty after it; the return PC is the MRET's target); the later redirect
  supersedes the earlier in fetch. Redirects of W events are never back to back.

Shadow stack implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``od_shadow_stack``: ``shadow_depth`` entries of ``od_ss_entry_t`` in flops (return PC and
``mepc`` without bit 0, ``mcause`` as the interrupt bit and the 7-bit code, the status fields,
the ``od_ss_ctx_t`` context: 548 bits), written with per-entry enables (push and fill write the
whole entry, a chain only the top entry's ID) and without reset; the bottom index, top index,
count and spilled count are reset registers. Index steps wrap at ``shadow_depth`` with a compare
(no modulo). Reads: the top entry (pop, chain test, complete ID) and the oldest entry's window
word (``shadow_depth``:1 then 21:1 multiplexers on registered indices, into the CSR read merge).
The staging entry has the same layout and takes one word per ``odssdata`` write. Assertions: one
operation per cycle, no push when full, no pop or ID update when empty, count within the depth,
top consistent with bottom and count.

Sequencer timing
~~~~~~~~~~~~~~~~

Measured with ``make -f syn/syn.mk synth-unit UNIT=od_trap`` (``od_trap`` with
``od_shadow_stack``; ASAP7, slow corner, 2.5 ns, ports timed as registered, after synthesis and
before placement), npu-control: worst slack +1748 ps (the shadow stack's top index into the
entry write enables); the ``odssdata`` window read (bottom index, entry and word multiplexers)
to ``csr_rd_rsp_o`` +1759 ps; the top entry (pop, chain test) into ``odlevel`` +1792 ps and into
``arch_pc`` +1796 ps; ``irq_req_i`` to ``irq_kill_o`` +1895 ps. 20,274 cells, 2,537 square
micrometres, 2,877 flops (the four entries of 548 bits and the staging entry are 2,740 of them).
Sensor-hub (``CFG=sensor``): worst slack +1788 ps, 11,498 cells, 1,776 flops. These figures
are from before the late arrival into chains and handlers' first cycles; after it, sensor-hub
(``make synth-unit UNIT=od_trap CFG=sensor``): worst slack +1783 ps (the same path), inputs to
registers +1859 ps (``irq_req_i`` and the candidate into the late-arrival selects and the
sequencer state), registers to outputs +1815 ps, 11,707 cells, 1,791 flops; npu-control was not
synthesized again. Placement and routing were not run for this unit.

Verification
------------

The CSR and trap behaviour is checked at the top level against the reference model (retire
records of CSR instructions, ECALL, MRET and faults). Each module carries concurrent assertions:
one responder hit at most, trap update and CSR write exclusive, exception and MRET exclusive,
W-event redirects never back to back; ``od_trap`` adds no MRET or WFI at W during an entry,
one CSR update per cycle and none with a CSR write, context restore and chain clear only with
the MRET alone in W; ``od_trap_seq`` the sequencer's: state known, take only in ``IDLE`` or
``FIRST`` (after an entry only with an instruction in E2 or W), late arrival only while
provisional and never with a take, no push or overflow entry with the mark pending, claim
and complete one-cycle pulses, issue hold during the push, push and overflow entry only with E2
and W empty, context clear of the push with no instruction leaving W, ``vec_done_i`` only during
a sequence, no pop or chain during an entry; ``od_trap_regs`` one level or ``EXC`` update per
cycle and none with its CSR write;
``od_shadow_stack`` one operation per cycle, no push when full, no pop or ID update when empty,
count within the depth, top consistent with bottom and count.

``dv/unit/trap/run.sh`` is a designer's bench (``od_trap`` with ``od_trap_seq``, ``od_trap_regs``
and ``od_shadow_stack``, and ``od_csr``
with the pipeline and controller driven by directed sequences; both configurations): entry with
the drain and the vector read at the cycles of the latency table, pop, tail chain, late arrival
(before the push, in the push cycle, in ``FIRST`` by the replacement update, into a chain),
takes in ``FIRST`` (the handler's first instruction in E2, and before a chained handler's first
instruction with the return PC from ``vec_pc_i``), the claim at the end of the provisional
window, cancel by an exception of an old instruction, a refetch during an entry, a take in the cycle
after a pop, no chain into a disabled class or at the threshold, overflow, spill, underflow and
fill through the window; and a second ``od_shadow_stack`` under 4,000 random operations (push,
pop, ID update, spill and fill, ignored ones included, staging writes) against a queue model,
with the top entry, the counts and every window word compared each cycle (the spilled count's
saturation at 255 is not reached). The directed checks use values written from this page; the
bench is not the unit's verification.
