Pipeline core: decode, issue, scoreboard, forwarding and commit
================================================================

This page is the microarchitecture of ``od_core`` (``rtl/core``), the D stage units of
``rtl/decode`` (``od_decode``, ``od_issue``, ``od_scoreboard``, ``od_sb_track``,
``od_regfile``), the branch unit ``od_branch_unit`` (``rtl/exec``) and the connection of the MAC
unit ``od_mac`` (its own microarchitecture is the MAC unit page). The pipeline, issue rules
and latency table are those of the architecture page; the instruction encodings are the
instruction-set page; the inter-unit signals are the interfaces page. ``rtl/decode/decode.f``
and ``rtl/core/core.f`` list the files; the shared types of this page are in
``rtl/decode/od_dec_pkg.sv`` (decoded instruction, forwarding select) and
``rtl/core/od_core_pkg.sv`` (stage records, forwarding multiplexer).

Structure
---------

::

   od_core_front ................  od_core_exec ..........................................
   od_core_fe --------bundle-> od_core_id ------------> od_core_ex ------> od_core_wb
   od_fetch (F1, F2)  consume  2 x od_decode  D/E1 reg  E1: 2 x od_alu     E2: results
   od_loop_buffer              od_issue                 od_branch_unit     E2/W reg
   od_align (queue, RVC)       od_scoreboard            od_mul, od_div     W: commit, trap
   od_hwloop                   od_regfile (W writes)    LSU, MAC requests  od_core_retire:
                                                        CSR, E1/E2 reg     retire records
        shared (od_core_exec): od_lsu (slot 0, E1..W), od_mac (slot 1, E1..W, accumulators),
                               od_core_fp (od_fpu), od_branch_file (flags)
        od_core_cs: od_csr, od_trap (with od_shadow_stack), od_pmp, od_core_dbg

``od_core`` holds three sub-units, each one module per file in ``rtl/core``: ``od_core_front``
(F1 to D: ``od_core_fe``, the front end with fetch, loop buffer and the hardware loops, whose
fetch side steers F2; ``od_align``; the D stage ``od_core_id``; and the rebuild marks of the
fetch-side loop state taken from the E2 and W records), ``od_core_exec`` (E1 to W: ``od_core_ex``,
``od_core_wb`` with ``od_core_retire`` forming the retire records, and the shared units
``od_lsu``, ``od_mac``, ``od_core_fp`` and ``od_branch_file``) and ``od_core_cs`` (control and
status: ``od_csr``, ``od_trap``, ``od_pmp``, the debug glue ``od_core_dbg`` with the halted state,
debug PC, resume redirect and the debug multiplexers of the register ports and the CSR bus, and
the registered event pulses of the counters). The cut follows the stage boundaries and the
control-and-status side; the sub-units are connected by name in ``od_core`` with the same cycle
timing as a flat connection (no register is added at a sub-unit boundary).
``od_core`` holds no logic but the stage-control equations, the occupancy signals and the debug
status outputs; every
stage module owns the pipeline register at its input side: ``od_core_ex`` the D/E1 and E1/E2
registers, ``od_core_wb`` the E2/W register. Each stage has one record per slot; each record
carries the ``older`` flag that says whether it is the older instruction of its bundle (an
instruction that issues alone is the older one). Valid bits are control state (reset); the
records are datapath registers loaded with their stage's advance.

Decode
------

``od_decode`` is combinational, one instance per bundle position, and fills ``od_dec_t``:

* steering: ``slot0_ok``, ``slot1_ok``, ``serial`` (serializing), ``no_pair`` (issues without a
  partner);
* operands: ``opa_sel`` (register, PC, zero, immediate), ``opb_sel`` (register, immediate), the
  two GPR read ports ``ra``/``rb`` with enables, the immediate (ALU immediate, branch offset,
  LSU byte offset, CSR ``uimm``);
* results: ``rd``/``rd_we`` (cleared for x0), ``rd2`` (``rd_y`` of the dual load), ``late`` (the
  result is known at the end of E2: loads, MUL, ARRD, accumulator extracts);
* unit and operation: ``od_unit_e`` (ALU, flag logic, branch/link, MUL, DIV, LSU, CSR, MAC,
  FPU), the ALU, MUL, DIV and branch operations, the control-flow kind for the predictor;
* the LSU request fields of ``od_lsu_req_t``; the CSR number, operation and write flag; MRET,
  WFI, FENCE.I;
* the predicate (``pred``, dynamic flag, predicate register ``[11:7]`` or accumulator), the
  static flag written (``sf_we``, ``sf_idx``), the flag-logic sources and the set of static
  flags read; the address registers and accumulators read and written.

Register sources sit in the rs1/rs2 fields except for the address-register loads and stores: the
index register of IDXR is read on port A (``[24:20]`` for loads, ``[11:7]`` for stores) and store
data on port B. The AR byte offset ``sext(off) << size`` is formed in D.

Legality. Every encoding of the instruction-set page is checked field by field: reserved
opcodes, ``funct3``/``funct7`` values, every "0" field of the extension formats, the reserved
addressing modes, the offset fields of POSTM/PREM and ``[26]`` of IDXR, ``ar_x = ar_y`` and
``rd_x = rd_y != x0`` of the dual load, reserved compare and unary codes, ``imm[4]`` of the
16-bit immediate shifts, the reserved predicates (``01000``, ``0n101`` to ``0n111``), a
dynamic predicate on an instruction without a predicate register (stores, compares, flag
logic, loop setup, ARWR, ARADDI, LBCTL), ``end <= start`` of the loop setups, odd accumulators
of the dual MAC operations, fractional dot products, the reserved rounding code, the
accumulator-move operations and their zero fields, and the F encodings (formats, rounding
modes, ``rs2`` fields). An RVC parcel the align unit could not expand arrives as the all-zero
word (bits ``[1:0]`` not ``11``). Illegal instruction takes ``mtval`` = the instruction bits
(the 16 raw bits, zero-extended, for RVC). FENCE and FENCE.I ignore their reserved fields, as
the base ISA requires. MRET in user mode is illegal (``umode_i`` from ``od_csr.priv_o``).

Class enables. ``od_dec_pkg`` has one enable per instruction class with a unit of its own:
``DEC_EN_MAC`` (MAC and accumulator operations; set, ``od_mac`` is connected), ``DEC_EN_LOOP``
(LPSETUP, LPSETUPI; set, ``od_hwloop`` is connected), ``DEC_EN_LBCTL`` (LBCTL, decoded with the
``lbctl`` flag and its operation in ``imm[1:0]``; set) and ``DEC_EN_FP`` (the F extension
including FLW/FSW; set, ``od_fpu`` is connected through ``od_core_fp``). The class is decoded completely (fields, slot, sources, destinations, accumulator
sets); while its enable is 0 the instruction is illegal. Setting the enable and connecting the
unit's E1/E2 ports in ``od_core_ex``/``od_core_wb`` is all a new unit needs from decode; FPRs
have a scoreboard of their own, ``od_fp_scoreboard`` (FP side, below; accumulators need only the predicate rule of
the scoreboard section).

Exceptions found in D (instruction access fault: a non-executable region, an AXI bus error or a
PMP denial of a parcel's word; illegal instruction, ECALL, EBREAK) turn the
record into a serializing slot-0 instruction without any side effect that traps at W. Priority:
access fault (``mtval`` = pc, or pc + 2 when only the second parcel's word faulted), illegal,
ECALL (code 8 or 11 by the privilege; ``od_trap`` applies the same rule), EBREAK (``mtval`` =
pc). Because it is serializing, a faulting instruction issues only when every older instruction
has left W, so a fetch fault on a discarded path never traps.

Where the exception is applied. The legality check is the deepest part of decode, so only the
scoreboards' E1 tracking takes the record with the exception override (``dec_o``). The issue
logic, the scoreboards' interlocks and forwarding selects, the register-file read addresses and
the D/E1 record take the record before it (``dec_pre_o``) and the exception bit as a late
input: ``od_issue`` treats an excepting instruction as serializing, slot-0 only and without
sources (its interlocks are ignored), exactly as the override would make it, and ``od_core_ex``
replaces an E1 record whose ``exc`` is set by the exception record
(``od_core_pkg::e1_exc_rec``: the decoded fields cleared but the exception's, no operands), so
E1 sees the record it saw when D applied the override.

Predicted-taken non-branches. When fetch predicts an instruction taken that is neither a
control transfer nor a hardware-loop end (a stale BTB entry), decode marks it ``badpred``: it
executes normally in whatever slot it uses, and at W it commits and then refetches its
sequential successor through ``od_trap``'s refetch (everything younger is flushed); the same
cycle sends ``od_bp_update_t`` with kind ``CF_NONE`` and ``mispredict`` so fetch invalidates the
entry.

Issue and steering
------------------

``od_issue`` decides, from the two decoded records and registered state only:

* the older instruction issues when it is valid, its sources are ready (scoreboard), E1 can take
  a bundle (no E1 hold), no serializing instruction is in E1, E2 or W, and, when it is
  serializing itself, E1, E2 and W are empty;
* it goes to its only slot, or, when it can use both, to slot 0 unless the younger instruction
  can only use slot 0 (so "ALU; branch" and "branch; ALU", "MAC; dual load" and "dual load; MAC"
  all pair);
* the younger instruction issues with it when it fits the other slot, its own sources are ready,
  neither is serializing nor ``no_pair``, and it does not depend on the older one: it reads (A,
  B or the dynamic predicate register) or writes a GPR the older writes (rd or rd_y); it reads or
  writes the static flag the older writes; it touches an address register the older writes, or
  writes one the older reads; accumulators likewise, including an accumulator predicate;
* ``consume`` is 0, 1 or 2; an instruction that does not issue is the older of the next bundle.

The D/E1 register holds the two records by bundle position and the steering bit (``d_swap``:
slot 0 takes position 1); ``od_core_ex`` steers them into the slots from the registered bit
(slot ``s`` holds position ``s ^ swap``, so the older flag of position 0 marks the older slot),
which keeps the steering's fan-out to every record bit out of the D path.

Writes of one register by both instructions of a bundle are treated as a dependency: no stage
ever holds two writers of one register, which keeps every forwarding select one-hot and every
write port of the register and branch files free of collisions.

Serializing instructions: CSR accesses, ECALL, EBREAK, MRET, WFI, FENCE, FENCE.I, LBCTL and
every instruction with a D-stage exception. They issue alone into slot 0
when E1, E2 and W are empty, and nothing issues while one is in E1, E2 or W; the next
instruction issues in the cycle after it has left W. DIV and REM are ``no_pair``: the divide
occupies E1 for ``DIV_CYCLES`` and holds everything behind it, so it issues without a partner
(the younger instruction of its bundle becomes the older of the next). LPSETUP and LPSETUPI are
``no_pair`` too, but not serializing: they issue without a partner into slot 0 and do not wait
for the pipeline or hold younger instructions; when one leaves E1 it writes the fetch-side loop
registers and, for a close body or a count of zero, redirects fetch from E1 like a mispredict
(three cycles); doc/hwloop.rst, section *Loop setup*, gives the distance rule and the costs.
Pairing an older slot-0
instruction with it is not done either: the two slots advance in lockstep, so the partner would
stay in E1 with the divide for ``DIV_CYCLES`` and its result would reach its consumers that much
later, while issuing it alone first costs the divide one cycle.

Events (registered in ``od_core_cs`` before ``od_csr``): ``HPM_DUAL_ISSUE`` counts cycles in which
two instructions enter E1; ``HPM_INTERLOCK`` counts cycles in which D holds a valid instruction,
E1 could take it, and it does not issue (scoreboard interlock or serialization wait).

Scoreboard
----------

``od_scoreboard`` uses one ``od_sb_track`` over the 32 GPRs with three writer ports: slot 0
``rd``, slot 1 ``rd``, slot 0 ``rd_y``. Its registered per-register state:

=================  =============================================================================
state              meaning
=================  =============================================================================
``e1_wr_q[p]``     one-hot mask of the register the E1 instruction of port ``p`` writes
``e1_v_q[p]``      port ``p`` of E1 is live (issued, not flushed)
``e1_late_q[p]``   its result is known only at the end of E2 (load, MUL, ARRD, extract)
``e2_wr_q[p]``     one-hot mask of the register the E2 instruction of port ``p`` writes
``e2_v_q[p]``      port ``p`` of E2 is live and writes (predicate true, not killed in E1)
=================  =============================================================================

The masks are loaded with their stage (E1 from the issued records, E2 from E1); the per-port
valid bits carry the flush, the mispredict kill and the predicate outcome, so the late E1
signals drive six flops rather than every mask bit; the E1 hits that feed the forwarding
selects are gated with the predicate outcome only, since a kill of E1 also discards the bundle
that would use them. Sources checked per bundle position: operand
A, operand B and the dynamic predicate register (whose flags travel with its value).

* Interlock (load-in-use, define-in-use, one cycle): a source matches a live late E1 writer.
  This uses registered state only (it ignores the E1 predicate), so the stall decision is early
  and deterministic: a consumer of a load waits one cycle whether or not the load is predicated
  off.
* Forwarding select of each register operand, one-hot (``od_fwd_sel_t``), registered with the
  instruction into D/E1: ``e2s0``/``e2s1`` when the youngest writer is in E1 now and will write
  (its ALU-class result is in the E2 result register next cycle); ``ws0``/``ws1``/``wy`` when it is
  in E2 now (the W result register next cycle: any result, loads and products included);
  ``opnd`` otherwise: the value read in D from the register file, whose write-through returns the
  W write of the same cycle. A writer that is predicated off in E1 is not selected: the E1 hit is
  gated with ``e1_wr_ok`` (late, feeding only the select flops), and E2 ports are live only for
  instructions that write.

Static flags and address registers need no interlock: every static-flag producer (compare, flag
logic) has latency 1 and is seen by E1 through the flag overlay below, and address-register
values are forwarded inside the LSU (pointer updates and ARWR from E2 and W into the AGU);
within a bundle, the dependency rules above apply. FPRs have their own tracker (FP side,
below); the FP flags need none (only serializing CSR instructions read them).

Accumulators. Their values need no interlock and no tracker: every MAC-class instruction reads
its accumulators in E2, where ``od_mac`` forwards the W result of the previous slot-1 instruction
(the MAC unit page, accumulator operand read), so MACs into one accumulator, and MAC followed by
an extract, ACCMV, ACCWH or ACCRL/ACCRH, issue back to back; MAC-class instructions run in slot 1
only, so a bundle never holds two of them. The GPR results of the extracts and of ACCRL/ACCRH are
``late`` writers of the GPR tracker (latency 2, forwarded from W like loads). The one accumulator
interlock is the predicate: an instruction whose dynamic predicate tests ``acc[k]`` reads the
flags in E1 from ``od_mac``'s predicate port, which shows the W value or the committed one, so it
does not issue while E1 holds an instruction that writes ``acc[k]`` (one cycle). The scoreboard
keeps the accumulators written by E1 as a registered 4-bit mask (``e1_acc_wr_q``, loaded from the
decoded ``acc_wr`` of the issuing bundle, held with E1, cleared by a flush); like the GPR
interlock it ignores the E1 predicate, so the stall is decided from registered state only.

Forwarding and the E1 hold
--------------------------

Forwarding sources of E1 are registers of ``od_core_ex`` only: the E2 result registers of both
slots (ALU, link, CSR read data, divide result) and the W forwarding registers, which hold the
W result of both slots and the W ``rd_y`` of the dual load. The E1 operand is an AND-OR of these
with the registered one-hot select (two gate levels, ``od_core_pkg::fwd_mux``), so the E1 path
is: forwarding mux, ALU adder, result multiplexer, E2 register.

The W forwarding registers (``wf_q``, ``wf_valid_q``) are ``od_core_ex``'s copy of the fields
of the W record that E1 reads; ``od_core_ex`` takes no W input. They load with the E2/W register
of ``od_core_wb``: the data when W advances and E2 is not held, the valid bits when W advances
(cleared when E2 is held or on a flush, else E2's valid bits). The values are those that enter
W: per slot the final E2 result and its V flag (``od_core_wb``'s E2 result selection, which puts
the load data, the multiplier, MAC or FPU GPR result in place of the E1 result: its outputs
``e2_result_o`` and ``e2_res_v_o``), the dual load's ``rd_y`` data (``e2_rd2_data_o``), and from
``od_core_ex``'s own E1/E2 register the destinations (``rd_we``, ``rd``, ``rd2_we``, ``rd2``)
and the static-flag write (``sf_we``, ``sf_idx``, ``sf_val``). The copy equals the W record in
every cycle in which W is valid (asserted in ``od_core_exec``), so forwarding and the flag
overlays behave as from the W record itself. The E1 operands and flag overlays thus start at
flops inside ``od_core_ex``, and so do the ALU, divider and multiplier inputs, the branch
compare and the JALR target; the inputs of the unit that still reach its E1 outputs
combinationally are the stage controls (``stall_e1_i``, ``flush_i``, ``irq_kill_i``), the
predicate outcome ``pe_true_i`` and the flag, CSR and FSW-data inputs, each a few gates from
the port it drives (the E1 kill, the mispredict, the predicated-off bits, the flags and the LSU
request).

While E1 is held (LSU E1 hold, unfinished divide, held E2) its producers move on: a result in
the E2 register goes to W, one in W to the register file. Each held cycle therefore writes the
forwarded operands back into the D/E1 register (the position record of each slot) and sets both
selects to ``opnd``; ``od_agu`` does the same with its own copy of operand A and its
address-register view (LSU page, Address generation); because the
scoreboard admits an instruction to E1 only when all its sources are available, the forwarded
value is always the final one.

Flags as seen by E1. The static flags of E1 are the committed flags of ``od_branch_file`` overlaid
by the static-flag writes of W (the W forwarding registers) and then of E2; the dynamic flags of
each slot's predicate register are the committed flags (branch-file read port indexed with the E1
record's predicate register), overlaid by a W write of that register and then an E2 write. When the
predicate register is an accumulator (``pred_acc``, slot 1 only) the flags are ``od_mac``'s
``pr_dflags_o`` for ``pred_reg[1:0]`` instead (W value, else committed; Z and S from the 40-bit
value, V stored). Z and S of a forwarded register come from its value (zero detect on the result
registers, in parallel with the index compares), V from the record. The overlays use registered
state only; an E1 writer is never needed because a reader does not pair with the writer of its
bundle. ``od_branch_file`` evaluates the predicates and the flag logic on these vectors.

E1
--

* Slot 0 and slot 1: ``od_alu`` on the forwarded operands, predicate evaluation, flag logic.
* Slot 0: ``od_branch_unit`` (below), the LSU request ``od_lsu_req_t`` (``valid`` and ``op``
  straight from the D/E1 register, as the LSU's hold logic requires; base, index and store data
  forwarded; ``e1_pred_off_i`` late), the CSR read (``re`` for every CSR instruction,
  ``rd_we`` when it writes) and the new CSR value (write, set or clear of the read data).
* Slot 1: ``od_mul`` (its E1 partial products, result in E2), ``od_div`` (``start_i`` while
  the divide is in E1, ``done_o`` registered; E1 is held until ``done_o``; ``cancel_i`` is the
  kill of slot 1: the flush, or a mispredict of an older slot-0 branch, which cannot pair with a
  divide today) and the ``od_mac`` request (below).

Predicated off: the instruction keeps its slot and retires, but its write enables (GPR, rd_y,
static flag) are cleared when it enters E2, the LSU and the MAC unit get ``e1_pred_off_i``, and
BRF, whose predicate is its branch condition, is never predicated off.

MAC unit
--------

``od_mac`` (``u_mac``) sits in ``od_core`` beside the LSU; ``od_core_ex`` builds its request and
``od_core_wb`` takes its results. Connections (the MAC unit page, integration):

=====================  ===========================================================================
port                   source
=====================  ===========================================================================
``req_i``              ``od_mac_pkg::mac_req_from_instr(e1_valid_q[1] && unit == UNIT_MAC,
                       e1_r[1].raw, fwd_a[1], fwd_b[1])``: the slot-1 E1 record with its
                       forwarded operands, not masked with the kills
``e1_adv_i``           ``!stall_e1``; ``e2_adv_i``: ``!stall_e2``; ``w_adv_i``: ``!stall_w``
``kill_e1_i``          ``kill[1]`` of ``od_core_ex`` (flush, or mispredict of an older branch)
``kill_e2_i``          ``flush`` (a trap, MRET or refetch at W)
``commit_i``           ``commit[1]`` of ``od_core_wb`` (``mac_commit_o``)
``e1_pred_off_i``      ``pred_off[1]`` (late; the unit only registers it)
``pr_idx_i``           ``pred_reg[1:0]`` of the slot-1 E1 record (``pr_idx[1]``)
``csr_*``              the CSR bus; the answer is ``unit_rsp_i[2]`` of ``od_csr`` (``NumRsp`` = 4)
``acc_v_o``            ``acc_v_i`` of ``od_branch_file`` (``odflags`` [11:8])
``test_en_i``          ``test_mode_i`` of ``od_core``
``ss_restore_i``       0, and ``ss_acc_i``, ``ss_v_i`` 0: the shadow stack is not built
=====================  ===========================================================================

Unused outputs: ``acc_wr_e1_o`` and ``acc_wr_e2_o`` (the predicate interlock uses the decoded
``acc_wr`` of the E1 record, registered in the scoreboard, which keeps the unit's combinational
decode out of the issue path), ``busy_o`` and ``ss_acc_o`` (for the shadow stack).

The unit never holds the pipeline. Its stage occupancy follows the core's: E2 takes the E1
request when E1 advances and it is not killed, empties when E1 is held and E2 advances, and
holds with a held E2; W takes E2 when E2 advances. A slot-1 W instruction that leaves without
committing (the older instruction of its bundle traps, refetches or is an MRET) always comes with
the flush, which is ``kill_e2_i``. In E2 the slot-1 result is ``e2_result_o`` with
``res_v = e2_dflags_o.v`` when the unit is ``UNIT_MAC`` (Z and S are formed from the value at W
like every GPR result's); extracts and ACCRL/ACCRH are ``late``, so no E1 consumer ever
forwards from the slot-1 E2 register while it holds a MAC result. The retire record of the slot-1
instruction (``rec[0]`` or ``rec[1]``, by age) carries ``acc_we = commit[1] ? w_acc_we_o : 0``
and ``acc_wdata = w_acc_wdata_o`` (``[0]`` the lower written index).

od_branch_unit
--------------

Resolution of BEQ..BGEU, BRF, JAL and JALR in slot 0, in the cycle the instruction leaves E1
(``resolve_i``: E1 advances and is not flushed), so a held branch redirects once.

=====================  ====  ==================  =================================================
port                   dir   type                meaning
=====================  ====  ==================  =================================================
``clk_i``, ``rst_ni``  in    ``logic``           clock, asynchronous reset
``valid_i``            in    ``logic``           E1 slot 0 holds a control-flow instruction
``resolve_i``          in    ``logic``           it leaves E1 this cycle, not killed
``op_i``               in    ``od_br_op_e``      operation
``kind_i``             in    ``od_cf_kind_e``    kind for the predictor
``pc_i``, ``rvc_i``    in    ``word_t``, logic   address and length
``imm_i``              in    ``word_t``          JALR offset
``target_i``           in    ``word_t``          pc + offset (added in E1)
``seq_pc_i``           in    ``word_t``          pc + length (added in D)
``pred_taken_i``       in    ``logic``           fetch predicted taken
``pred_target_i``      in    ``word_t``          predicted next PC
``loop_edge_i``        in    ``logic``           fetch took a loop back edge after it
``a_i``, ``b_i``       in    ``word_t``          forwarded rs1, rs2
``cond_i``             in    ``logic``           BRF: the predicate holds
``next_pc_o``          out   ``word_t``          resolved next PC (retire record)
``mispredict_o``       out   ``logic``           the prediction was wrong
``redirect_o``         out   ``od_redirect_t``   registered redirect (``REDIR_MISPREDICT``)
``bp_update_o``        out   ``od_bp_update_t``  resolution, valid with ``resolve_i``
=====================  ====  ==================  =================================================

Resolved next PC: taken: ``target_i``, or ``(rs1 + imm) & ~1`` for JALR; not taken:
``seq_pc_i``, or ``pred_target_i`` (the loop start) when fetch took a loop back edge after the
instruction. Predicted next PC: ``pred_target_i`` when predicted taken, else ``seq_pc_i``. A
mispredict is any difference of the two, so a taken branch to its own fall-through is not a
mispredict. The compares of the registered PCs (``target_i`` and the fall-through against the
prediction) run in parallel with the condition; only JALR adds after the forwarding mux before
its compare. ``bp_update_o`` is combinational (fetch registers it); the redirect is registered
and reaches F1 in the next cycle. A resolved mispredict discards the bundle issuing from D in the
same cycle and a younger slot-1 instruction of the branch's bundle, and the registered redirect
empties the align unit in the next cycle: exactly three bubbles between the branch and its
correct successor in E1.

E2 and W
--------

E2 completes slot 0 with the LSU response (load or ARRD data, ``rd_y`` data, precise fault with
cause and ``mtval``, access addresses and pointer updates for the retire record; a fault is ignored
for a predicated-off or already trapping instruction) and slot 1 with the multiplier or the MAC GPR
result, and registers the records into W. The LSU's E2 hold keeps E2 and sends W a bubble. The
completed results (``e2_result_o``, ``e2_res_v_o``, ``e2_rd2_data_o``) also go to the W
forwarding registers of ``od_core_ex`` ("Forwarding and the E1 hold").

W commits in program order (``older`` flag):

* the older instruction commits unless it traps; if it traps, or is an MRET, FENCE.I or
  ``badpred`` instruction, or od_hwloop makes it refetch (``cm_kill_young_o``), the younger one
  does not leave W (``od_trap`` flushes it with everything younger);
* the younger instruction commits unless it traps or the older one stops it; if it traps, the
  older one commits in the same cycle and the younger's exception goes to ``od_trap``;
* ``od_trap_req_t`` carries the oldest exception (cause, ``mtval``, pc), MRET and the WFI level;
  ``refetch_i`` the FENCE.I or ``badpred`` refetch, or od_hwloop's loop refetch
  (``cm_redirect_o``), with the instruction's next PC. ``od_trap``
  answers with the flush of everything younger (combinational from W registers) and the
  registered redirect. These requests are not gated with the W hold: only a WFI holds W, and a
  WFI is alone in W, so this keeps ``od_trap``'s WFI stall out of a loop;
* commits write the register file (ports slot 0 rd, slot 1 rd, slot 0 rd_y), the branch file
  (static flags and dynamic flags in age order, the dual load's two writes adjacent; Z and S
  from the value, V from the record, 0 for loads), broadcast ``od_csr_wr_t``, give the LSU
  ``commit_i`` for slot 0 and the MAC unit ``commit_i`` for slot 1 (its accumulator writes and
  V flags become architectural);
* ``instret`` counts committed and predicated-off instructions, registered for ``od_csr``; an
  instruction that writes ``minstret``/``minstreth`` itself is not counted (its write wins over
  its own increment).

Hardware loops (``od_hwloop``, doc/hwloop.rst) and the loop buffer (``od_loop_buffer``,
doc/loop_buffer.rst) are instantiated in ``od_core_fe``; ``test_mode_i`` opens the buffer's array
clock gate. E1 adds to the E2 record the loop fields of slot 0: ``lp_valid`` (an LPSETUP/LPSETUPI not
predicated off), ``lp_lid``, ``lp_end`` (``pc + offset``, one adder), ``lp_count`` (the
forwarded ``x[rs1]`` or the immediate), ``lbctl_valid`` and ``lbctl_op``, ``cf_taken`` (the
branch unit's taken bit of a control transfer), and for both slots ``seq_pc`` (``pc + length``)
and the fetch marks ``loop_end``. od_core_wb gives od_hwloop, in age order, the E2 ``seq_pc``
with the E2/W register enable, and at W the commits, the taken transfers (``cf_taken`` or MRET),
the marks, the loop setup and LBCTL of the older instruction (valid only when it commits). It
takes back ``cm_next_pc_o``: the next PC of every instruction that is not a taken transfer (the
loop start after a back edge, ``end`` after a skipping setup) in the retire record and as the PC
of every W refetch (FENCE.I, ``badpred``, the loop refetch). The loop refetch (``cm_redirect_o``)
goes to ``od_trap`` as a refetch; ``w_commit_i[1]`` depends on ``cm_kill_young_o`` only, never on
the refetch request, and ``od_trap``'s WFI hold depends on the WFI alone (a WFI is alone in W and
does not trap when it waits), so there is no combinational loop. LBCTL and writes of a loop CSR
or ``odlbctl`` refetch their successor; LPSETUP and LPSETUPI do not: when one leaves E1,
od_core_ex gives od_hwloop its loop, start, end and count (``e1_lp_*``) for the fetch-side copy
and raises its own E1 redirect for a close body or a count of zero (doc/hwloop.rst, *Loop
setup*); od_core gives od_hwloop the E2 setup (``e2_lp_valid``, ``e2_lp_lid``: an LPSETUP in
E2 and its loop) and
the E2 flush. Rebuild: ``rb_valid`` is the OR of
the two registered redirects; ``rb_marks`` are the marks of the valid E2 instructions and of W
instructions that stay in W (only a WFI holds W), all masked with the flush of the cycle.
od_hwloop is the fourth CSR owner of ``od_csr`` (lp0start to lp1count and odlbctl), ``od_trap``
the fifth (odlevel, odthresh, odssctl, odvtab, odssidx, odssdata), the FPU (``od_core_fp``) the
sixth (fflags, frm, fcsr) and ``od_pmp`` the seventh (pmpcfg0 to pmpcfg15, pmpaddr0 to
pmpaddr63; ``NumRsp`` = 7). The loop buffer is invalidated by od_hwloop's
``lb_inval_all_o`` (LBCTL, odlbctl) and by
a committing FENCE.I, so that its refetch sees the ITCM as the drained stores left it (also code
written into the ITCM through the AXI slave, once software executes FENCE.I). The loop buffer's
hit event is ``HPM_LB_HIT`` (``mhpmcounter4``); fetch counts
``HPM_ITCM_READ`` only for reads without a hit. The buffer's debug read port is the debug unit's
(``dbg_lb_*``), and a debug ITCM write invalidates the buffer one cycle after its grant
(``dbg_lb_inval_i``, ORed into ``inval_all_i``).

Retire records (``retire_o``, ``rec[0]`` older): pc, raw bits, RVC, predicated-off, trap with cause
and ``mtval``, every GPR write (x0 writes are not reported), the dual load's second write, pointer
updates, the accumulator writes, the static flags after the write, the CSR write, both memory
accesses (load data after extension, store data masked to its size) and the next PC in program order
(resolved target of a taken transfer, od_hwloop's next PC otherwise, the trap entry
``{mtvec[31:2], 00}`` for a trap, ``od_trap``'s ``mret_next_pc_o`` for MRET: ``mepc`` or the popped
return PC), the FPR write and the fflags after an FPU instruction. The record of a committed CSR
write leaves one cycle after the instruction: in that cycle E1 and W are empty (the instruction is
serializing), the CSR is read back through the E1 read port, and the record carries the value
after the write as its owner stored it (read-only bits and WARL fields applied). The bundle is then
registered once more in ``od_core_retire`` (the FPU writes its FPR result in FW, one cycle after
W): ``retire_o`` leaves one cycle after the instructions left W (the late records one cycle after
they are formed), with the FPU's FW value and flags filled in (Interfaces page, Retire interface).
The interrupt fields are in the next section; they are formed in the W cycle and pass the retire
register with the rest of the record.

Interrupts
----------

``od_trap`` sequences interrupt entry and return (trap page, "Interrupt entry and return" and
"The trap sequencer"); the pipeline side is:

* Take (``irq_kill_o``, cycle ``c``; also raised by a late arrival in ``FIRST``, which kills the
  replaced handler's instructions in D and E1 the same way): D issues nothing (``iss_kill``, like a mispredict; the
  align unit is emptied by the ``REDIR_VECTOR`` or overflow ``REDIR_TRAP`` redirect of the next
  cycle). ``od_core_ex`` clears the E1 valid bits even while E1 is held (a divide, an LSU E1
  hold, a held E2), sends bubbles to E2 (``kill`` of both slots), cancels the divider
  (``cancel_i``; the divide is replayed after the return, from the return PC), and takes the
  kill into the branch resolution (``resolve``), so neither the mispredict redirect nor the
  predictor update of the E1 branch happens. The LSU's ``kill_e1_i`` is ``flush | irq_kill``, the
  MAC unit's and the FPU's the slot-1 kill, so all three drop their E1 request (an FDIV or FSQRT
  in E1 is cancelled like the divide and replayed after the return); the scoreboards drop the E1
  ports
  (``od_sb_track``, the accumulator E1 mask and ``od_fp_scoreboard``'s E1 writers clear killed
  ports while E1 is held). E2 and W
  proceed; they are the *old* instructions whose commit the push waits for.
* Issue hold: ``issue_hold_o`` (a register) makes E1 look occupied to ``od_issue``, so nothing
  issues and nothing is consumed from the align unit from the take to the push cycle ``p``
  inclusive, and in the cycle after a late arrival in ``p`` or ``FIRST``; the handler's first
  instruction is decoded in machine mode with the cleared loop state.
* Occupancy for the drain, from stage registers: ``serial_e2w_i`` (a serializing instruction in
  E2 or W), ``e2_any_i``, ``w_any_i``, ``e2_adv_i = !stall_e2``, ``w_adv_i = !stall_w``;
  ``w_retire_i`` (the older W instruction leaves W, whatever its outcome) and ``w_next_pc_i``
  (the retire record's next PC of the youngest instruction leaving W, od_hwloop's loop start
  after a back edge), from which ``od_trap`` keeps the return PC.
* Vector read: ``vec_done_i`` is od_fetch's ``vec_done_o`` (fetch page, "Interrupt vector read");
  ``vec_valid_i``/``vec_pc_i`` are its handler redirect and handler address (``arch_pc`` after a
  tail chain).
* DSP context: ``ctx_i`` is gathered from ``od_hwloop`` (starts, ends, counts, lock mode),
  ``od_branch_file`` (static flags, z/s/v of x1..x31) and ``od_mac`` (accumulators; their V
  flags are ``acc_v_o``), all committed registers. ``ctx_o`` with ``ctx_restore_o`` goes to the
  three units' ``ss_restore_i`` ports, ``ctx_clear_o`` to od_hwloop's ``ss_clear_i``; they act at
  the end of the cycle, in cycles in which no state of theirs commits (asserted in each unit).
* CSRs: ``od_csr`` takes ``od_trap``'s entry, return and chain updates (``irq_enter``,
  ``irq_return``, ``irq_chain`` with mepc, mcause, privilege, MPIE, MPP) and gives it MIE, MPIE,
  MPP, mcause and the ``mie`` bits; the ``mie`` bits are also the controller's class enables
  (``irq_msie_o``, ``irq_mtie_o``, ``irq_meie_o``), ``irq_msip_i``/``irq_mtip_i``/``irq_meip_i``
  are ``od_csr``'s ``mip`` inputs (and so the WFI wake).
* Retire record (``od_core_retire``): while ``intr_mark_o`` is 1 the older record leaving W (the
  handler's first instruction, committed, predicated off or trapping; for the overflow trap the
  first instruction at ``mtvec``) carries ``intr_before``, ``intr_ovf``, ``intr_id`` and
  ``intr_prio``; a CSR-writing first instruction takes them into its delayed record. A chaining
  MRET (``mret_chain_o``, combinational in its W cycle; the MRET is alone in W) carries
  ``tail_chain`` with the chained ID and priority; its record is held in a register until fetch
  has read the chained vector and leaves in the cycle of the handler redirect with ``next_pc`` =
  the handler address (the vector word); nothing else retires meanwhile (asserted). An MRET
  that raises the shadow-stack underflow exception (``mret_ufl_o``) retires as a trap (cause 25,
  ``mtval`` 0, next PC the trap entry) and is not counted in ``minstret``; the commit signals of
  the units are left alone for it, since it writes nothing and is no loop end, which keeps
  ``od_trap``'s decode (which depends on od_hwloop's loop refetch) out of a combinational loop.
  Every record, the held chaining MRET's included, then passes the retire register, so
  ``retire_o`` shows the marks one cycle after the record was formed.

Entry latency, with the cycle numbers of the trap page: the take in cycle 2, ``REDIR_VECTOR`` in
F1 in 3, ``vec_done`` in 4, the handler redirect in F1 in 5 (the push is in 5 when E2 and W were
drained by the end of 3), the handler line in F2 in 6 and the first handler instruction valid in D
in 7, issuing in 7. Return: MRET in W with the pop in cycle 3 after its issue, ``REDIR_XRET`` in
F1 in 4, D in 6. These figures follow from the RTL structure; the interrupt tests of the
verification page measure them (see Verification status).

Timing of the kill. ``irq_req_i`` is the controller's request, a few gates from its flops (two
4-bit compares, the class select, an AND); ``od_trap`` ANDs it with registered sequencer state,
``mstatus.MIE``, the registered ``serial_e2w_i`` and the W event decode (the same decode that
forms ``flush_o``, which includes od_hwloop's loop refetch from W registers). From there
``irq_kill`` goes the way ``flush`` goes today plus one OR: the E1 and E2 valid flops, the
scoreboard port valid flops, the divider cancel into its state flops, the branch unit's
``resolve`` (redirect valid flop, predictor update into fetch's registered update and the
resolved return stack), the LSU and MAC E1 kills (valid flops of their E2 registers) and the D
issue kill (E1 valid and scoreboard). Like ``flush`` it reaches the load enables of the
multiplier's and the divider's E1 registers (their start is qualified by the slot kill); it
drives no address and no record register: records and masks load unconditionally as for the
mispredict kill. The path is therefore the flush path with the controller's compare in front of
it. Every other interrupt signal into the pipeline is a register or a few gates from registers:
``issue_hold_o``, ``intr_*``, ``ctx_*`` and the vector read's outputs.

Measured with the interrupt logic (``make synth-unit UNIT=od_core CFG=npu``, the flow and SDC of
the table below, after synthesis, registered ports): every flop endpoint meets 2.5 ns, worst
+382 ps (``od_mac``'s W accumulator data); the W-decode paths that carry ``flush`` and
``irq_kill`` end with +448 ps in the speculative return stack, +465 ps in the multiplier's E1
registers and +483 ps in the divider's; the clock-gate enable latches meet with time borrowing
(the W commit into ``od_mac``'s accumulator clock gate borrows 136 ps of the half period);
186,911 cells, 23,076 square micrometres. ``irq_req_i`` is not among the 20 worst paths. The
sensor-hub configuration was not synthesized with the interrupt logic.

FP side
-------

The F extension adds an FPR file, an FPR scoreboard and the FPU (Floating-point unit page) to the
two slots; FP instructions are never predicated and raise no exception after D (their only
exceptions are illegal instruction and, for FLW/FSW, the LSU faults).

* Slots: the FPU is in slot 1 (every OP-FP and FMADD-family instruction), FLW and FSW are slot-0
  loads and stores. An FP instruction pairs with a slot-0 instruction in either order (FSW;FMADD,
  FMADD;FLW, ALU;FADD, FCVT;branch and so on) unless the younger reads or writes an FPR that the
  older writes, or a GPR by the rules above; FDIV and FSQRT are ``no_pair``. GPR results of the
  FPU (FEQ/FLT/FLE, FCLASS, FMV.X.W, FCVT.W(U).S) are ``late`` GPR writers of slot 1 (latency 2,
  from the W result register, like MUL).
* FPR file ``od_fpr_file`` (in ``od_core_id``): 32 x 32 flops, not reset. Read ports 0 to 2 read
  ``rs1``/``rs2``/``rs3`` of the bundle's FPU instruction (the older one when both positions hold
  one: the younger cannot issue with it), port 3 the FSW's store data; the address of each port is
  a 2:1 choice between the two positions' decoded fields, so an FMA in slot 1 and an FSW in slot 0
  read in one cycle. Write port 0: an FLW committing at W, with write-through into the D read.
  Write port 1: the FPU's FW write (data late in the cycle, no write-through). Port 0 wins when
  both write one register (the FLW is the younger).
* Scoreboard ``od_fp_scoreboard`` (in ``od_core_id``): FLW writers in E1, E2, W and FPU FPR
  writers in E1, E2, W (index registers with valid bits that follow the stage control exactly)
  and in FW (the FPU's registered ``fpr_we``/``fpr_waddr``). Per bundle position the sources a,
  b and c: a source stalls D while an FLW that writes it is in E1 (load-in-use, one cycle) or an
  FPU writer is in E1, E2 or W (define-in-use: FPU FPR results have the issue distance 4). Otherwise
  its one-hot select ``od_fp_sel_t`` names the youngest writer: ``wl`` (an FLW in E2: the slot-0
  W result register in the next cycle), ``opnd`` (an FLW in W through the write-through, or no
  writer), ``ff`` (the FPU writer in FW: the FPU's forwarding register in the next cycle). Stage
  order is age order, so the youngest writer is the one in the earliest stage. The stall uses
  registered state and the decoded indices only; it joins the GPR stall into ``od_issue``.
* E1 (``od_core_fp``): the D/E1 register of the FPR operands (slot 1: a, b, c; slot 0: b, the FSW
  data) and of slot 1's FPU operation (``od_dec_t.fpu_op`` of the D record, loaded like
  ``od_core_ex``'s D/E1 register, so that the FPU's operation decode starts at a flop of the unit),
  the AND-OR forwarding multiplexers over the value read in D, the W result register of slot 0
  and the FPU's forwarding register, and the FPU request (operand a is slot 1's forwarded GPR for
  FCVT.S.W(U), FMV.W.X, BFDOT and BFCVT.S.BF16, operand b for BFDOT). While E1 is held the
  forwarded values are captured and the selects switch to ``opnd``, as for the GPRs; the
  operation is kept. The FSW data enters the LSU request's ``wdata``.
* Kill and cancel: the FPU's E1 kill is slot 1's E1 kill (the flush, the interrupt take, the
  mispredict of an older slot-0 branch), the signal that also cancels the integer divider; a cancelled FDIV/FSQRT is
  fetched again and restarts (replay). ``kill_e2`` is the flush; the FPU's commit is slot 1's W
  commit, and an FP instruction that committed completes in FW whatever happens behind it.
* Structural conflicts: none can arise. Every FPU FPR result has the same latency and one FPU
  instruction enters E1 per cycle, so FW writes are in order, one per cycle; FLW has its own port;
  slot-1 GPR results of the FPU use slot 1's W port like MUL. Every FP timing is fixed at issue.
* W: an FLW commit writes the FPR file; a commit of an FPU instruction or an FLW sets
  ``mstatus.FS`` to Dirty (``fs_dirty_o`` to ``od_csr``); ``od_csr`` also makes ``fflags``,
  ``frm``, ``fcsr`` illegal while FS is Off, and decode makes every F instruction illegal then.

Timing of the FP side: the D path gains the 2:1 port-address choice in front of the FPR read
(about the depth of the GPR read); the issue path gains 5-bit compares of the decoded FPR indices
with registered indices, beside the GPR late-writer match; the E1 FPR operand path is the AND-OR
(0.2 ns) in front of the FPU's E1 (Floating-point unit page). The retire register adds no logic
path but the FW value into its output.
PMP. ``od_pmp`` (doc/pmp.rst) is the seventh CSR owner of ``od_csr`` (``unit_rsp_i[6]``;
``NumRsp`` = 7: branch file, LSU, MAC unit, hardware loops, ``od_trap``, FPU, PMP). Its fetch port
takes ``od_fetch``'s F1 line address and fetch privilege (through ``od_core_fe``: machine mode
for the fetches of a trap or interrupt entry, doc/pmp.rst, Privilege) and returns the two word
allow bits that fetch registers into F2; its two data ports take the LSU's E2 registers (X or
single access, Y access of the dual load) and return the allow bits that the LSU folds into its
E2 fault and into the core-local register-port request. ``od_core_wb`` refetches the successor
of every committed PMP CSR write; during an interrupt entry that refetch registers the vector
again (``od_trap``). Neither check changes a stall or hold equation: the holds that depend on a
PMP result (the end of a denied AXI or core-local load's E2 hold) use the LSU's registered
copies.

Stage control
-------------

==============  ==============================================================================
signal          equation and timing
==============  ==============================================================================
``stall_w``     ``od_trap.wfi_stall_o`` (a WFI waiting for an interrupt)
``stall_e2``    ``stall_w | lsu.e2_hold_o``
``stall_e1``    ``stall_e2 | lsu.e1_hold_o | div_wait | fpu_hold`` (divide in E1, ``done_o`` not
                yet set; FDIV/FSQRT in E1, the FPU's ``e1_hold_o``)
``issue``       D issues only when ``!stall_e1``, so every producer moves exactly one stage when
                its consumer enters E1 (the forwarding selects assume it)
``flush``       ``od_trap.flush_o``: discards D, E1, E2 and the younger W instruction
``mispredict``  E1 resolution: discards the D bundle and the younger E1 slot
``irq_kill``    ``od_trap.irq_kill_o`` (interrupt take, late arrival in ``FIRST``): discards the D
                bundle and E1, also a held E1; E2 and W continue
``issue_hold``  ``od_trap.issue_hold_o`` (register): D issues nothing, from the take to the push
                and in the cycle after a late arrival in the push cycle or in ``FIRST``
==============  ==============================================================================

All holds come from registers: the LSU holds are registered-state based, ``done_o`` of the divider
is a register, the WFI stall depends on W registers and the interrupt-pending state. LSU E1 holds
only occur with an LSU instruction in slot 0 (the unit computes them from the E1 register), and a
divide or WFI is alone in its stage, so no unit other than the LSU ever sees its E1 access held by
another unit. The MAC unit has no hold; a MAC in E1 beside a held LSU access waits with it (its
request stays valid, it captures nothing until E1 advances). The fetch unit's ``flush_i`` of the
align unit is the OR of the two registered redirects, and ``od_align`` masks the bundle in that
cycle.

Timing
------

Target: 2.5 ns at the ASAP7 slow corner (about two 32-bit adds). The paths of this page:

* E1 ALU path: forwarding AND-OR on registered one-hot selects (about 0.2 ns), 32-bit add in
  ``od_alu`` (about 1.1 ns), result multiplexer by the registered unit field (0.1 ns), E2 result
  register: about 1.5 ns.
* E1 branch path: forwarding (from the D/E1, E2 and W forwarding registers of ``od_core_ex``),
  JALR add (1.1 ns), 32-bit compare with the predicted PC (0.3 ns), mispredict, then the kill
  fan-out: the redirect valid bit, the two E1 and two E2 valid bits (through the issue kill) and
  the scoreboard's E2 port valids. Conditional branches are shorter: their taken PC (one adder
  from the D/E1 register) and fall-through PC are compared with the prediction in parallel
  with the condition. Keeping the kill away from the record and mask registers is what holds this path:
  records and masks load unconditionally, the redirect PC loads with every resolution, only
  valid bits take the kill, and the forwarding selects of the issuing bundle use the predicate
  outcome alone (a killed E1 also kills that bundle).
* Predicate path: flag overlays from registers (index compares and zero detect in parallel),
  the branch file's evaluator, then the predicated-off signal into a few write-enable flops, the
  scoreboard port valids and the registered ``e1_pred_off_i`` of the LSU and the MAC unit; BRF
  continues into the mispredict above with a shorter front part than JALR. The accumulator
  predicate flags come from ``od_mac`` registers (index compare, 40-bit zero detect, about
  0.5 ns) in parallel with the GPR overlays and are selected by the registered ``pred_acc``.
* E1 MAC path: forwarding AND-OR (0.2 ns) into the MAC unit's E1 (operand crossbar, Booth
  multipliers, compressors, about 1.4 ns by the MAC unit page) into its E1/E2 register. The
  extract result leaves ``od_mac`` at about 1.5 ns and takes one 2:1 multiplexer (the unit
  field) into the slot-1 W result register.
* D issue path: the accumulator predicate interlock adds a 4:1 select of registered bits by the
  decoded predicate register and an AND with the decoded ``pred_dyn``/``pred_acc``, beside the
  GPR late-writer match.
* D issue path into the align read pointer (the front end's critical path): the bundle comes
  from align registers; decode of the class bits, the one-hot decode of the source fields ANDed
  with the registered late masks, the 5-bit intra-bundle compares, and the issue equations,
  about 14 gate levels, into ``consume`` which only selects among three precomputed align
  states. The illegal checks (an exception makes the instruction serializing) run beside it and
  enter the issue equations last.
* D operand path: register-file read (32:1 multiplexer with the W write-through compare on
  registered W addresses) from the decoded source fields before the exception override,
  operand multiplexer, D/E1 register; the D adder pc + length runs beside it.
  Neither the steering nor the exception override is on it (both are applied in E1).
* E1 record: the steering multiplexer (registered select) and the exception record (registered
  ``exc``) in front of every E1 path of ``od_core_ex``; the branch target pc + offset is added
  there from the registered pc and immediate, in parallel with the branch condition.
* W path: commit decision from W registers, write enables into the register file and the
  write-through multiplexer of the D read.

Measured after synthesis (ORFS, ASAP7 slow corner, ideal clocks and wires, ``od_core`` as the
top with registered ports, syn/od_unit.sdc), worst setup slack against 2.5 ns per path group,
before the MAC unit was connected (``od_core`` has not been synthesized with it yet; ``od_mac``
alone met timing, see the MAC unit page):

=============================================================  ==============  ==============
path                                                           npu-control     sensor-hub
=============================================================  ==============  ==============
whole ``od_core`` (the LSU's AGU into its E2 registers)        294 ps          537 ps
W result register, forwarding, ALU, E2 result register         314 ps          751 ps
D/E1 register, forwarding, ALU, E2 record                      324 ps          \-
forwarding into the multiplier's E1 registers                  438 ps          \-
align bundle, decode, D/E1 register                            487 ps          904 ps
mispredict kill into the scoreboard port valids and E2 valid   620 ps          \-
align bundle, decode, issue, ``consume``, align position       715 ps          858 ps
mispredict redirect PC register                                800 ps          \-
=============================================================  ==============  ==============

(``\-``: not in the reported worst paths of that run, so above the last one listed.) Placement
and wires will take part of these margins; the E1 ALU path is the one to watch.

``od_core_ex`` alone with the ports' budget of the block boundary (``make synth-unit
UNIT=od_core_ex CFG=sensor OD_UNIT_IO_PCT=30``, after synthesis, 2026-12-21; 750 ps outside the
unit on each port, so 950 ps for a path from an input to an output): worst setup slack +296.4 ps,
register to output (the steering select of the D/E1 register through the forwarding and the ALU
into ``e1_result_o``, the E1 results that ``od_agu`` copies); input to output +598.4 ps (the
slot-0 predicate outcome ``pe_true_i`` through the mispredict into ``e1_kill_o``), input to
register +1,200.6 ps, register to register +1,075.5 ps; 27,997 cells. Before the D/E1 record by
position (2026-12-20): +495.6 ps, register to output +643.1 ps, 24,350 cells. No path from a port
passes the forwarding multiplexers. No layout (``make pnr``) of this RTL has run. ``od_core_id``
with the same target: +116.5 ps on every path (``consume_o`` +149.9 ps, the D record +156.6
ps), was -175.9 ps before the steering, the D exception and the branch target moved to E1.

Assertions
----------

Each module ends with its concurrent assertions (``ifndef SYNTHESIS``): one-hot forwarding selects
(scoreboard output and D/E1 register), forwarding never from a late result in E2, no issue into a
held E1, exactly one older instruction per issued, E1 and W bundle, serializing instructions alone
and only into an empty pipeline, instructions only in slots that can execute them, one writer per
register and stage, x0 never tracked, younger commits only with or after the older, no retire record
of a younger instruction without the older one, no commit while W is held, a committed W slot
emptied, one exception at a time, the CSR read-back alone, mispredict redirects halfword aligned and
never in two consecutive cycles, the consume count within the valid instructions, accumulator
predicates only in slot 1, a MAC-class instruction in E2 always with the unit's result, and
accumulator writes in a retire record only from a MAC-class instruction in W slot 1 (``od_mac`` adds
its own lockstep, kill and commit assertions). ``od_decode``, ``od_decode_ext`` and ``od_issue``
are combinational and use deferred immediate assertions (slot constraints, serializing
instructions in slot 0, side-effect-free exceptions; one class per instruction, LSU and
control-flow classes in slot 0 only, MAC and FPU in slot 1 only, DIV and loop setup without a
partner, an excepting instruction serializing, slot 0 only and of no class; in ``od_issue`` the
consume count against the slots, no issue under an interlock, a serialization wait, a full E1
or a debug block, a pair only of independent instructions that may pair, and the steering rule
above). ``od_core_fe`` asserts the front-end handshakes (at most one back edge and only of an
armed loop, an undo only in the cycle after its edge, a one-hot loop-buffer candidate select,
second-line hits only for a fired pair lookup, the loop-buffer debug read answered in the next
cycle, a pair's second line the next line, its copy of ``odcfg[0]`` equal to ``od_csr``'s) and
``od_core_exec`` the unit requests (the LSU
request from slot 0 of E1, MAC and FPU requests from slot 1 and never together, the MAC's E2
result with slot 1 of E2, ``od_core_ex``'s W forwarding registers equal to the W record).

od_core ports
-------------

Parameters: ``Cfg`` (``od_pkg::od_cfg_t``); type parameters ``itcm_fetch_req_t``,
``itcm_fetch_rsp_t``, ``line_req_t``, ``line_rsp_t`` (od_pkg), ``dtcm_req_t``, ``dtcm_rsp_t``,
``itcm_req_t``, ``itcm_rsp_t`` (od_tcm_pkg) and ``retire_t`` (``od_retire_bundle_t``).

=========================  ====  =========================  =====================================
port                       dir   type                       meaning
=========================  ====  =========================  =====================================
``clk_i``                  in    ``logic``                  core clock
``rst_ni``                 in    ``logic``                  asynchronous reset, active low
``test_mode_i``            in    ``logic``                  scan test: clock gates on
``boot_addr_i``            in    ``logic [31:0]``           first fetch address (a register of
                                                            ``od_dsp_top``, stable)
``hart_id_i``              in    ``logic [31:0]``           mhartid (a register of
                                                            ``od_dsp_top``, stable)
``itcm_fetch_req_o``       out   ``itcm_fetch_req_t``       F1 line request to the ITCM arbiter
``itcm_fetch_rsp_i``       in    ``itcm_fetch_rsp_t``       grant and line data
``line_req_o``             out   ``line_req_t``             fetch line request to the BIU
``line_req_ready_i``       in    ``logic``                  request taken
``line_rsp_i``             in    ``line_rsp_t``             in-order line response
``xdtcm_core_req_o``       out   ``dtcm_req_t``             LSU E1 read of the X DTCM
``xdtcm_core_gnt_i``       in    ``logic``                  core grant
``xdtcm_core_rsp_i``       in    ``dtcm_rsp_t``             read data in E2
``xdtcm_drain_req_o``      out   ``dtcm_req_t``             store-buffer drain
``xdtcm_drain_gnt_i``      in    ``logic``                  drain accepted
``ydtcm_*``                       as X                       Y DTCM, same five ports
``itcm_core_req_o``        out   ``itcm_req_t``             data-side ITCM load (from E2)
``itcm_core_gnt_i``        in    ``logic``                  grant
``itcm_core_rsp_i``        in    ``itcm_rsp_t``             line the cycle after the grant
``itcm_drain_req_o``       out   ``itcm_req_t``             store-buffer drain to the ITCM
``itcm_drain_gnt_i``       in    ``logic``                  drain accepted
``sb_full_o``              out   ``logic``                  store buffer full (drain first)
``tcm_force_i``            in    ``logic``                  forced AXI-slave slot this cycle
``evt_bank_conflict_i``    in    ``logic``                  a TCM requester lost its bank
``evt_stolen_slot_i``      in    ``logic``                  forced slave slot (event counter)
``biu_*``                  \-    od_biu_pkg                 LSU data side to the BIU (LSU page)
``periph_req_o``           out   ``reg_req_t``              core-local register request (LSU)
``periph_rsp_i``           in    ``reg_rsp_t``              its response, the next cycle
``irq_req_i``              in    ``logic``                  controller request (``irq_req_o``)
``irq_cand_valid_i``       in    ``logic``                  candidate valid (registered)
``irq_cand_id_i``          in    ``irq_id_t``               candidate ID (registered)
``irq_cand_prio_i``        in    ``irq_prio_t``             candidate priority (registered)
``irq_msip_i``             in    ``logic``                  ``mip.MSIP`` (registered)
``irq_mtip_i``             in    ``logic``                  ``mip.MTIP`` (registered)
``irq_meip_i``             in    ``logic``                  ``mip.MEIP`` (registered)
``irq_claim_o``            out   ``logic``                  claim of ``irq_claim_id_o`` (register)
``irq_claim_id_o``         out   ``irq_id_t``               the ID whose handler is entered
``irq_complete_o``         out   ``logic``                  complete of ``irq_complete_id_o``
``irq_complete_id_o``      out   ``irq_id_t``               the ID whose handler returns
``irq_level_o``            out   ``irq_prio_t``             ``odlevel`` (register)
``irq_thresh_o``           out   ``irq_prio_t``             ``odthresh`` (register)
``irq_msie_o``             out   ``logic``                  ``mie.MSIE`` (register)
``irq_mtie_o``             out   ``logic``                  ``mie.MTIE`` (register)
``irq_meie_o``             out   ``logic``                  ``mie.MEIE`` (register)
``dbg_halt_req_i``         in    ``logic``                  debug: stop issue, drain, halt
``dbg_irq_mask_i``         in    ``logic``                  debug: take no interrupt
``dbg_ebreak_halt_i``      in    ``logic``                  ``CTRL.EBREAK_HALT`` (register)
``dbg_halted_o``           out   ``logic``                  halted (register)
``dbg_issue_o``            out   ``logic``                  D issues at least one instruction
``dbg_pipe_empty_o``       out   ``logic``                  E1, E2 and W are empty
``dbg_d_valid_o[2]``       out   ``logic``                  align bundle position valid
``dbg_d_pc_o[2]``          out   ``word_t``                 its PC (align registers)
``dbg_issue_block_i[2]``   in    ``logic``                  the position may not issue (late)
``dbg_e2_acc_o``           out   ``dbg_acc_t``              slot-0 access performed in E2
``dbg_wp_hit_i``           in    ``logic [NumWp]``          watchpoint hits of that access
``dbg_wp_commit_o``        out   ``logic [NumWp]``          the W instruction with hits commits
``dbg_ebreak_o``           out   ``logic``                  an EBREAK in W halts (no commit)
``dbg_gpr_req_i``          in    ``dbg_rf_req_t``           GPR access of a halted core
``dbg_gpr_rsp_o``          out   ``dbg_rf_rsp_t``           its value, same cycle
``dbg_fpr_req_i``          in    ``dbg_rf_req_t``           FPR access of a halted core
``dbg_fpr_rsp_o``          out   ``dbg_rf_rsp_t``           its value, same cycle
``dbg_csr_rd_req_i``       in    ``od_csr_rd_req_t``        CSR read of a halted core (E1 port)
``dbg_csr_rd_we_i``        in    ``logic``                  the access writes (read-only check)
``dbg_csr_rdata_o``        out   ``word_t``                 read data, same cycle
``dbg_csr_illegal_o``      out   ``logic``                  illegal with machine privilege
``dbg_csr_wr_i``           in    ``od_csr_wr_t``            CSR write (the W write broadcast)
``dbg_dpc_o``              out   ``word_t``                 debug PC: next PC in program order
``dbg_dpc_wr_i``           in    ``dbg_pc_wr_t``            debug write of the next PC
``dbg_lb_inval_i``         in    ``logic``                  invalidate the loop buffer
``dbg_lb_*``               \-    as ``od_loop_buffer``      loop-buffer debug read port
``sleep_o``                out   ``logic``                  sleeping in WFI (registered)
``retire_o``               out   ``retire_t``               instructions leaving W, rec[0] older
=========================  ====  =========================  =====================================

``irq_id_t`` and ``irq_prio_t`` are ``od_irq_pkg``'s; the type parameters ``reg_req_t`` and
``reg_rsp_t`` default to ``od_irq_pkg::od_reg_req_t``/``od_reg_rsp_t`` and go to ``od_lsu``.
The debug type parameters ``dbg_rf_req_t``, ``dbg_rf_rsp_t``, ``dbg_pc_wr_t`` and ``dbg_acc_t``
default to the ``od_dbg_pkg`` structs; ``NumWp`` is ``max(1, Cfg.num_watchpoints)``. The debug
ports and their timing are specified on the debug page (doc/debug.rst, od_dbg_core ports and
Integration into the core and the top level); ``od_core_dbg`` (``u_cs.u_dbg``) holds the halted
state, the debug PC, the resume redirect and the multiplexers of the register ports and the
CSR bus.

Verification status
-------------------

The top-level suite and the constrained-random streams of ``dv`` run against the reference
model, the MAC programs among them: ``dsp_mac`` (every MAC and accumulator operation, saturation,
rounding, the CSRs, back-to-back MACs with every reader behind them, accumulator predicates, MAC
and dual load paired in both orders, MACs around an E2 hold, beside a trapping load and a
mispredicted branch, illegal encodings; both configurations), ``dsp_mac_perf`` and the random
``mac_mix`` streams on two seeds. ``dsp_mac_perf`` measured, on npu-control, 0.50 cycles per tap
and 2.00 instructions per cycle in the inner loop of its 64-tap Q15 FIR (dual load and MACD
pairs), and 0.72 cycles per tap for the whole filter with its per-output overhead (no hardware
loop). The hardware-loop programs: ``loop_basic`` (both configurations: LPSETUP/LPSETUPI, nested
loops with separate and shared ends, count 0 and 1, bodies of one to five instructions with
16-bit ones, an end on a 32-bit instruction straddling a line, the loop CSRs, a branch out of a
body, a predicated-off last instruction, exceptions in a body and as its last instruction, a call
from a body, an end inside a 32-bit instruction), ``loop_lb`` (loop buffer: a body that fits, lock mode for a while-loop, unlock and
invalidate through LBCTL and odlbctl, measured with ``mhpmcounter3``/``4``), ``loop_fir`` (the
64-tap FIR with a zero-overhead inner loop: 2.00 instructions per cycle in the inner loop, no ITCM
read of the output loop after its first pass, 0.60 cycles per tap for the whole filter: one
output per pass of the outer loop, a far inner setup that costs its issue slot, the extraction
in the free slots of the next output) and the random ``hwloop_mix`` streams on two seeds. The F
programs (the ``f_*`` directed programs and the ``rand_fp_*`` streams, listed on the verification
pages) run the F extension through this pipeline in both configurations against the reference
model, and the user-level ones against QEMU and Spike.

Interrupts: the interrupt programs of the suite (``irq_*`` and the ``irq_storm_*`` streams, with
the interrupt agent and its monitor) were run against the RTL of this page in both
configurations; the monitor measured 7 cycles from the synchronized request to the handler's first
instruction in D for an entry into an idle pipeline and 6 cycles for a return (MRET issue to the
return target in D), 8 for a tail chain, the figures of the cycle table; from the take to the
handler in D it measured 5 cycles in every vectored entry of the suite (3 for the overflow trap,
which needs no vector read). The results of the suite and the open findings are on the
known-issues page.
