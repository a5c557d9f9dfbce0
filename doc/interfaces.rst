Inter-unit interfaces
=====================

This page fixes what passes between the units. The types are in ``rtl/pkg/od_pkg.sv``. Every
module takes ``parameter od_pkg::od_cfg_t Cfg``; clocks are ``clk_i``, resets ``rst_ni``
(active low, asynchronous assert, released through ``od_rst_sync`` in ``od_dsp_top``).

Pipeline control
----------------

The pipeline is in order and lockstep: both slots of a stage advance together. ``od_core``
produces one set of stage controls that every unit with pipeline state follows:

=================  =================================================================================
signal             meaning (all computed in ``od_core``; each is registered-state based where noted)
=================  =================================================================================
``issue``          D hands the bundle (0, 1 or 2 instructions) to E1 at the end of this cycle
``e1_adv``         the instructions in E1 move to E2 at the end of this cycle
``e2_adv``         the instructions in E2 move to W at the end of this cycle
``w_adv``          the instructions in W leave (commit or trap) at the end of this cycle
``kill_e1``        the instructions in E1 are discarded at the end of this cycle (mispredict of an
                   older instruction, trap, interrupt)
``kill_e2``        the instructions in E2 are discarded (trap or interrupt at W)
``commit[s]``      slot ``s`` in W commits architecturally this cycle (valid, not trapping, not
                   killed; predicated-off instructions "commit" nothing but still retire)
=================  =================================================================================

Stall sources and their timing:

* D interlock (load-in-use, define-in-use, flag-in-use, serialization, slot conflicts): from the
  scoreboard, which holds registered per-register "ready at" state; inserts a bubble into E1.
* E1 hold: divider busy (registered), FDIV/FSQRT of the FPU not finished (its ``e1_hold_o``, a
  function of the E1 register and the divider's registered state), LSU forced-slot stall (registered in the TCM arbiter one
  cycle ahead), a load or dual load while the store buffer is full (the drain gets the bank
  first), a store in E1 that the buffer could not take at commit (registered count), a FENCE
  until the store buffer has drained. Holds D and E1.
* E2 hold: a load or store waiting on the BIU or the core-local region, or a data-side ITCM access
  waiting for its bank. Holds D, E1 and E2; W receives a bubble.

Front end to decode
-------------------

``od_align`` presents an ``od_bundle_t`` (``inst[0]`` is the older, RVC already expanded). Decode
answers in the same cycle with ``consume`` (0, 1 or 2, oldest first). ``consume`` is the known
critical path of the front end: it is computed from the bundle's predecoded class bits and the
registered scoreboard state, and the align unit uses it only to select between three precomputed
read-pointer values.

Redirects (``od_redirect_t``) reach F1 in the cycle after they are decided (registered at the
source): the E1 mispredict redirect, and the trap unit's trap/return/FENCE.I/vector redirect, which
has priority. A redirect flushes the fetch queue and the align unit in the same cycle. A
``REDIR_VECTOR`` redirect makes fetch read the vector word and register it as the handler
redirect, a third F1 source below the trap unit's (fetch page, "Interrupt vector read").

Interrupt take (``od_trap.irq_kill_o``): ``kill_e1`` of every unit and the D issue kill, never
``kill_e2``; E2 and W complete. ``issue_hold_o`` then keeps D from issuing until the push. The
DSP context of the shadow stack (``od_ss_ctx_t``) is gathered in ``od_core`` from the committed
registers of ``od_hwloop``, ``od_branch_file`` and ``od_mac`` (their ``ss_*_o`` ports); its restore
(``ss_restore_i``) and od_hwloop's clear (``ss_clear_i``) act at the end of the cycle in which
``od_trap`` asserts them (pipeline page, Interrupts).
``od_bp_update_t`` comes from E1 with the resolution of every control-flow instruction: valid for
one cycle per resolved instruction (in its E1 cycle or with its redirect), and only for
instructions that are not discarded. An instruction that was predicted taken but is not a
control-flow instruction mispredicts to ``pc + len`` and reports ``kind = CF_NONE`` with
``mispredict = 1``. The align unit is flushed by either redirect
(``flush = redirect_trap.valid | redirect_br.valid``).

Mispredict penalty: three bubbles at every target alignment. A target in the last halfword of an
ITCM line is fetched as a line pair (doc/fetch.rst, Line pairs), so a 32-bit instruction that
straddles two lines costs no extra cycle; the exceptions, each a static function of the code
layout, are listed there (an armed hardware-loop end at halfword 0 of the second line, AXI
fetch). A data-side ITCM access that holds the bank also delays fetch; it depends only on the
program.

``pred_taken``/``pred_target`` travel with the instruction; the branch unit compares the
resolved next PC against ``pred_target`` (or ``pc + len`` when not predicted taken) and raises
a mispredict on any difference. ``loop_end`` marks an instruction after which fetch took a
hardware-loop back edge.

Line-request interface (fetch to AXI)
-------------------------------------

``od_line_req_t`` (valid/ready) and ``od_line_rsp_t`` (valid only, in order). The requester issues
a request only when it has room for the response (the fetch queue reserves a line per outstanding
request), so responses never wait. A redirect does not cancel requests in flight: the requester
drops their responses by counting. ``line_req`` may change or drop while it is not accepted;
the BIU samples it only on valid and ready. Fetch uses it for uncached lines (the cache disabled,
or the non-cacheable window), which reach the BIU through ``od_icache_port``; cached lines go to
the instruction cache on ``od_ic_req_t``/``od_ic_rsp_t`` (doc/icache.rst, Interfaces), whose
requests a redirect discards (``kill``) instead of being dropped by counting.

ITCM fetch port
---------------

``od_itcm_fetch_req_t`` in F1 and ``od_itcm_fetch_rsp_t``: ``gnt`` depends only on registered
arbiter state (a data-side ITCM access reserved one cycle ahead takes the bank); ``rdata`` is valid
the cycle after a granted request. On a loop-buffer hit fetch keeps ``req`` and sets ``lb_hit``:
the arbiter grants as before and gives the bank controller the read as for a miss, which only
leaves its RAM unread, so the freed cycle never goes to another requester or to a merged or
held word of the bank; what a hit or miss changes in timing is in doc/loop_buffer.rst, Summary.

A fetch that starts at the last halfword of an ITCM line is a *pair* (doc/fetch.rst, Line
pairs): ``pair = 1`` requests line ``addr`` and line ``addr2 = addr + 1`` (the other bank) under
the one ``gnt``; ``lb_hit2`` suppresses the read of ``addr2`` as ``lb_hit`` does for ``addr``;
``rdata2`` returns ``addr2`` with ``rdata``. ``addr2`` is defined only with ``pair = 1``
(the arbiter reads it only then). Fields: ``req``, ``addr`` (line
address), ``lb_hit``, ``pair``, ``addr2``, ``lb_hit2``; response ``gnt``, ``rdata``, ``rdata2``.

Load-store unit
---------------

``od_lsu_req_t`` is presented by ``od_core`` for the slot-0 instruction in E1, with operand values
after forwarding. In the same cycle the LSU computes the address (``od_agu``; pointer values are
forwarded inside the AGU from its own E2/W pipeline so back-to-back post-modify on one register
issues every cycle), decodes the region and starts the DTCM read (the core port has the highest
priority of the bank, so it needs no grant). Signals beside the request:

* ``e1_pred_off_i``: the E1 instruction is predicated off (may arrive late in the cycle; the LSU
  only registers it). A predicated-off access updates no pointer, buffers no store, and its
  pointer result is not forwarded.
* ``e1_hold_o``: registered-state based; the LSU cannot take the E1 access this cycle.
* ``e2_hold_o``: the E2 access waits (AXI, core-local region, data-side ITCM access).
* ``od_lsu_rsp_t`` in E2: load data (both halves for the dual load), the precise fault (misaligned,
  access fault, dual load not split X/Y), the access addresses and the pointer updates for the
  retire record.
* ``commit_i``: the LSU instruction in W commits: its store becomes committed in the store buffer
  and its pointer updates become architectural. ``kill_e1``/``kill_e2`` discard speculative state.

Store-buffer drain, AXI-slave and debug requesters reach each TCM bank through ``od_tcm_arb``
(priority: core, drain, slave, debug; drain first when the buffer is full; starvation counter for
the slave). Their request/grant structs are internal to ``rtl/tcm`` and ``rtl/lsu`` and described
in their microarchitecture sections.

Execute units
-------------

* ``od_alu``: combinational, ``op_i`` (``od_alu_op_e``), ``a_i``, ``b_i`` -> ``result_o``,
  ``cmp_o`` (compare result bit), ``sat_o`` (V). Fits in E1 with the forwarding muxes in front.
* ``od_mul``: two stages; operands captured at the end of E1 when ``e1_adv``; ``result_o`` and
  ``valid_o`` during E2 (to be registered into W); ``e2_adv_i`` and ``kill_e2_i`` control the
  second stage.
* ``od_div``: ``start_i`` is a level, sampled while the divider is idle; fixed latency:
  ``done_o`` rises in the ``od_pkg::DIV_CYCLES``-th cycle and holds until ``e1_adv_i``;
  ``busy_o`` registered; ``cancel_i`` (the kill of the slot holding the divide, ``kill_e1`` of
  slot 1) stops it at any iteration and a new start is accepted in the next cycle.
* ``od_mac``: slot 1, E1, E2 and a speculative W stage; never holds the pipeline. ``req_i``
  (``od_mac_req_t``) is the slot-1 E1 instruction with its forwarded operands, captured at
  ``e1_adv``; ``kill_e1_i`` is the slot-1 ``kill_e1``, ``kill_e2_i`` the flush,
  ``e1_pred_off_i`` late (registered only), ``commit_i`` the slot-1 commit. The GPR result
  (extracts, ACCRL, ACCRH) and its V flag come in E2 (``e2_result_o``, ``e2_dflags_o``) and are
  registered into W by ``od_core``; the W accumulator writes (``w_acc_we_o``,
  ``w_acc_wdata_o``) go into the retire record with the commit. ``pr_dflags_o`` gives the flags
  of the accumulator a slot-1 E1 predicate tests (combinational from registers). The unit answers
  the CSRs 0x830 to 0x837 on the CSR bus and provides the ``odflags`` [11:8] V flags to the
  branch file (``acc_v_o``).
* ``od_branch_unit``: E1; resolves conditional branches, BRF, JAL, JALR; produces the redirect
  (registered) and ``od_bp_update_t``.
* ``od_branch_file``: committed static flags and per-GPR dynamic flags, written at W; read ports
  for D; predicate evaluation from the pipeline's forwarded flags.

CSR bus and trap unit
---------------------

``od_csr_rd_req_t``/``od_csr_rd_rsp_t`` in E1 and ``od_csr_wr_t`` at W (see od_pkg). ``od_csr`` owns
the standard CSRs and decodes legality for every number; units that own custom CSRs answer with
``hit``; a number is legal only when ``od_csr`` or a connected unit claims it, so the numbers of
units not built yet are illegal. ``od_csr`` also takes the write intent of the E1 access
(``rd_we_i``) for the read-only check and returns ``illegal_o``. ``hit`` and ``rdata`` are
meaningful only in a cycle with ``re``. ``od_trap`` takes ``od_trap_req_t`` from W and produces the
trap redirect (``mtvec`` base) and the return redirect (``mepc``), both registered.

Retire interface
----------------

``od_retire_bundle_t`` leaves ``od_core`` and ``od_dsp_top`` (port ``retire_o``): one record per
slot per cycle, ``rec[0]`` always the older, each describing an instruction leaving W (committed,
predicated off or trapping) with every state write and memory access. It is the input of the
scoreboard and of the trace encoder; fields are commented in od_pkg. Beyond those comments:

* ``mem[k].rdata`` is the loaded value after sign or zero extension; ``mem[k].wdata`` is the
  store data aligned to bit 0 (the access size's bytes);
* a write of ``x0`` is not reported (``gpr_we`` 0);
* ``sflag_wdata`` is the whole static-flag vector after the write;
* ``csr_wdata`` is the register after the instruction: for a write of ``lp{i}count`` by the last
  instruction of an active body, the value after the loop-end decrement.

Control-transfer field of the record: ``taken`` is set for a conditional branch (RV branch,
``C.BEQZ``, ``C.BNEZ``, ``BRF``) or a jump that went to its target, the branch unit's resolved
outcome as E1 decides it (the same bit tells ``od_hwloop`` that the last instruction of a body was
a taken transfer, which leaves the count); it is 0 for every other record and for a trapping one.
``next_pc`` cannot replace it: a not-taken branch that is the last instruction of an active loop
body has ``next_pc`` = the loop start (the back edge), as a taken branch to that start has. The
trace encoder takes its outcome bits from it (doc/trace.rst, BMAP).

Floating-point fields of the record:

* ``fpr_we``, ``fpr_waddr``, ``fpr_wdata``: the FPR write of FLW (C.FLW, C.FLWSP) and of every FPU
  instruction with an FPR destination (arithmetic, FSGNJ*, FMIN/FMAX, FCVT.S.W(U), FMV.W.X); the
  FPU's GPR results (compares, FCLASS, FMV.X.W, FCVT.W(U).S) are ``gpr_we``/``gpr_wdata`` writes;
* ``fflags_we``: set for every committed FPU instruction (OP-FP and the FMADD family, whatever its
  destination and whether or not it raised a flag); FLW and FSW do not set it;
* ``fflags_wdata`` (5 bits, NV DZ OF UF NX from bit 4 to bit 0): the whole ``fflags`` after this
  instruction's flags were ORed in, so the scoreboard compares the accrued state in program order.
  A CSR write of ``fflags``, ``frm`` or ``fcsr`` is reported as every CSR write, through
  ``csr_we``/``csr_wdata`` (the value after the write).

Extension-state fields of the record: ``xs_we`` (``od_pkg::NUM_XS_WR`` = 3 enables),
``xs_idx`` and ``xs_wdata`` (one register number and one value per enable). They report the
writes of DSP-extension registers that have no field of their own, made by the instruction itself
(a CSR instruction on any of these registers reports ``csr_we``/``csr_wdata`` instead).
``xs_idx`` names the register by its CSR number (``od_isa_pkg::CSR_*``; Registers page, "Custom
user CSRs"); ``xs_wdata`` is the register's value after the write. Entries fill from [0] up, in
this order:

===========================  ==================================================================
instruction                  entries
===========================  ==================================================================
LPSETUP, LPSETUPI of loop i  [0] ``lp{i}start`` = ``pc + 4``; [1] ``lp{i}end``; [2] ``lp{i}count``
                             (count zero included: the loop is written and stays inactive)
ARWR of ``m``, ``b``, ``l``  [0] ``m{ar}`` (``0x818 + ar``), ``b{ar}`` (``0x820 + ar``) or ``l{ar}``
                             (``0x828 + ar``) with ``x[rs1]``; ARWR of ``a`` is a pointer update
                             and reports ``ar_we[0]``, as the other pointer updates do
LBCTL                        [0] ``odlbctl`` (``0x809``), in the form of the CSR write with the
                             same effect: [0] the lock mode after the instruction, [1] 1 for
                             unlock all lines, [2] 1 for invalidate all lines, [31:3] 0
===========================  ==================================================================

The enables are 0 for a predicated-off or trapping instruction. Three entries are the most one
instruction writes (a loop setup). The hardware-loop count decrement at a loop end has no entry:
it shows in ``next_pc`` (the back edge or the fall-through) and in later reads of
``lp{i}count``. Timing: the fields come from the W record (the LSU response carries the ARWR
field and value, the E2 record the loop setup and LBCTL operation) and from the committed lock
mode of ``od_hwloop``, and enter the retire register like every other field; the commit
decision only gates the enables, as for every write field.

The FPU writes an FPR one cycle after the instruction left W (stage FW, Floating-point unit page),
so ``od_core`` registers the whole bundle once more and fills ``fpr_wdata`` and ``fflags_wdata`` in
that cycle: ``od_core``'s ``retire_o`` leaves one cycle after the instructions leave W, and
``od_dsp_top``'s registered port one cycle after that. The order and content of the records are
unchanged by the delay.

Trace encoder inputs
--------------------

``od_core`` outputs for the trace encoder (doc/trace.rst), all from registers of the core:
``trc_priv_o`` (2 bits, ``od_csr``'s ``priv_o``: 11 machine, 00 user) and ``trc_lp_start_o``,
``trc_lp_end_o``, ``trc_lp_count_o`` (``word_t`` per hardware loop, the committed loop registers
of ``od_hwloop`` that the shadow stack saves). Both show the state in the cycle the instructions
are in W, before their commit; ``od_trace`` delays them by three registers (the two of the
records' path to ``retire_o`` and its own input register) to line them up with the records. ``od_pkg::od_trace_port_t`` (``valid``, ``data[63:0]``) is the type of
``od_dsp_top``'s ``trace_o``.

Top-level structure and names
-----------------------------

``od_dsp_top`` instantiates ``u_core`` (``od_core``), the TCM banks as generate arrays
``g_itcm[b].u_bank``, ``g_xdtcm[b].u_bank``, ``g_ydtcm[b].u_bank`` (``od_tcm_bank``, b = 0, 1), each
with its RAM wrapper ``u_ram`` (``od_ram_1p``), the bank arbiters, and the reset synchronizers.
ITCM bank ``b`` holds the 64-bit lines whose line address bit 0 equals ``b``; X/Y DTCM bank ``b``
holds the 32-bit words whose word address bit 0 equals ``b``; the RAM index is the remaining
address bits within the region.
