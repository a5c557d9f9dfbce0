CSRs and trap unit
==================

This page is the microarchitecture of ``rtl/trap``: the CSR file ``od_csr`` and the trap
sequencer ``od_trap``. The architectural content of each CSR is on the registers page; causes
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
mstatus                MIE [3], MPIE [7], MPP [12:11]; MPP writes 01/10 become 00          MPP=11
mstatush               reads 0, writes ignored                                            \-
misa                   ``0x4090_1104`` (MXL 1, C, I, M, U, X); F joins with the FPU;      \-
                       writes ignored
mie                    MSIE [3], MTIE [7], MEIE [11]                                      0
mip                    MSIP, MTIP, MEIP from the inputs; writes ignored                   \-
mtvec                  BASE [31:2], MODE reads 0                                          0
mscratch               32 bits                                                            0
mepc                   [31:1], bit 0 reads 0                                              0
mcause                 [31] and [5:0]                                                     0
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

Not implemented here, hence illegal until their unit is connected: fflags/frm/fcsr (FPU),
pmpcfg/pmpaddr (PMP), odlevel/odthresh (interrupt controller), odssctl (shadow stack), and every
other number of the registers page, which their owners answer (0x800 to 0x8FF).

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
``irq_wake_i``         in    ``logic``           an enabled interrupt is pending (WFI wake)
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
* ``refetch_i``: redirect ``REDIR_FENCEI`` to ``refetch_pc_i``.
* ``flush_o`` is combinational in the same cycle (from W-stage registers), so nothing younger
  advances into W; the redirect is registered and valid for one cycle in the next cycle, with
  priority over the E1 mispredict redirect at F1.
* ``wfi``: ``wfi_stall_o = wfi & ~irq_wake_i``; ``od_core`` then holds W and everything behind
  it. When an enabled interrupt becomes pending (globally enabled or not) the WFI retires.
  ``sleep_o`` is the stall registered.

Hooks for the units not built yet:

* interrupt entry: the interrupt controller's request is taken at the interrupt point between E2
  and E1; ``od_trap`` gains an interrupt request input, flushes D and E1 only (not W), writes
  ``mcause`` with bit 31, ``mepc`` with the PC of the oldest flushed instruction, and redirects to
  the vector-table fetch;
* shadow stack (``od_shadow_stack``): pushes when the last instruction before the interrupt point
  has committed and pops on the return; its overflow and underflow traps enter through the same
  exception path with causes 24 and 25;
* priority levels and threshold (``odlevel``, ``odthresh``) join as CSRs of the trap unit with
  their own ``od_csr_rd_rsp_t`` element;
* PMP (``od_pmp``): its CSRs answer through ``unit_rsp_i`` and its faults arrive as ordinary
  access-fault exceptions in ``trap_req_i``.

Verification
------------

The CSR and trap behaviour is checked at the top level against the reference model (retire
records of CSR instructions, ECALL, MRET and faults). Each module carries concurrent assertions:
one responder hit at most, trap update and CSR write exclusive, exception and MRET exclusive,
redirect valid for one cycle only.
