Integer execute units and branch file
=====================================

This page is the microarchitecture of ``rtl/exec``: the two ALUs (``od_alu``), the multiplier
(``od_mul``), the divider (``od_div``) and the branch file (``od_branch_file``). The branch unit
(``od_branch_unit``) is described with the pipeline in its own page. Instruction semantics are
those of the instruction-set page; types are in ``rtl/pkg/od_pkg.sv``. Every module takes
``parameter od_pkg::od_cfg_t Cfg``; the clocked ones take ``clk_i`` and ``rst_ni`` (active low,
asynchronous). ``rtl/exec/exec.f`` lists the files of the folder.

Stage summary
-------------

===================  =====  ========================================================================
unit                 slot   timing
===================  =====  ========================================================================
``od_alu`` (two)     0, 1   combinational inside E1; result registered into E2 by ``od_core``
``od_mul``           1      partial products and carry-save reduction in E1, registered at
                            ``e1_adv``; final 64-bit add in E2, ``result_o`` registered into W by
                            ``od_core``
``od_div``           1      iterative in E1: ``od_pkg::DIV_CYCLES`` = 34 cycles in E1, operand
                            independent, cancellable by ``cancel_i`` in any cycle
``od_branch_file``   \-     state written at W; read ports combinational for D; predicate and
                            flag-logic evaluators combinational for E1
===================  =====  ========================================================================

od_alu
------

Combinational. Implements every operation of ``od_alu_op_e``: the RV32I ALU operations, LUI and
moves (``ALU_PASSB``), the custom-0 SIMD ALU operations and the custom-3 compares.

Ports:

===============  ======  ==================  ====================================================
port             dir     type                meaning
===============  ======  ==================  ====================================================
``op_i``         in      ``od_alu_op_e``     operation (from the E1 pipeline register)
``a_i``          in      ``word_t``          first operand after forwarding: ``rs1`` (PC for AUIPC)
``b_i``          in      ``word_t``          second operand after forwarding: ``rs2`` or immediate
``result_o``     out     ``word_t``          result; compares return ``zext(cmp_o)``
``cmp_o``        out     ``logic``           compare result (``ALU_CMP*`` only, else 0)
``sat_o``        out     ``logic``           V: the operation saturated or clamped (any lane)
===============  ======  ==================  ====================================================

Operand conventions (decode places immediates in ``b_i``):

* ``ALU_SLL``, ``ALU_SRL``, ``ALU_SRA``, ``ALU_SRAR``: shift amount ``b_i[4:0]``.
* ``ALU_SLL16``, ``ALU_SRA16``, ``ALU_SRAR16``: shift amount ``b_i[3:0]`` (SLLI16, SRAI16,
  SRARI16 and the register form SRAR16 all use the low four bits).
* ``ALU_CLIP``, ``ALU_CLIPU``, ``ALU_QNT8``, ``ALU_QNT16``: ``n = b_i[4:0]``.
* ``ALU_BFEXT``, ``ALU_BFEXTU``, ``ALU_BFINS``: ``b_i`` is the ``rs2`` value
  (``pos = b_i[12:8]``, ``len = b_i[4:0]``, insert value ``b_i[31:16]``).
* Unary operations (ABS*, CLS*, UNPK*, SWAP16) use ``a_i`` only.
* Compares: ``b_i`` is ``rs2`` or ``sext(imm5)``; ``cmp_o`` goes to the static flag write at W.

``sat_o`` is 1 only for ADDS16, SUBS16, ADDS8, SUBS8, ABS16, ABS8, ABS, CLIP, CLIPU, QNT8 and QNT16
when a lane saturated or the value was clamped; every other operation gives 0 (the V flag rule of
the instruction-set page).

Structure and timing. The budget is E1 with the forwarding muxes in front, so the ALU is kept to
about one 32-bit add of depth:

* One shared lane adder does ADD, SUB, SLT(U), the ordered compares, the packed ADD/SUB (plain and
  saturating) and MIN/MAX. It is a single 35-bit adder over the four byte lanes with one separator
  bit between neighbouring lanes. Per separator the operand bit pair is (1, 0) to propagate the
  carry (lanes joined), (0, 0) to kill it (lanes split, add) or (1, 1) to inject the +1 of the
  next lane's two's-complement subtraction (lanes split, subtract). The carry out of the top lane
  gives the unsigned compare. Lane overflow comes from the lane sign bits; saturation and the
  MIN/MAX select are one mux level after the adder.
* ABS, ABS16, ABS8 use a separate lane-split incrementer on ``~a_i`` (no operand mux in front of
  the main adder).
* Shifts are log-depth barrel shifters: one 32-bit left, one 32-bit logical/arithmetic right and
  two 16-bit lane shifters. Rounding shifts use ``(x >>> sh) + x[sh-1]`` (equal to the rounding
  formula of the instruction-set page), so a rounding shift is a shifter followed by an
  incrementer. QNT8/QNT16 saturate from the shifted value and the round bit in parallel with the
  increment (range check by all-equal tests of the upper bits).
* CLS and CLS16 count the leading zeros (``od_lzc``, a log-depth tree) of the bits below the lane
  sign bit XORed with the sign: ``a[30:0] ^ {31{a[31]}}`` for CLS, per halfword for CLS16.
* CLIP/CLIPU and the bit fields use mask generation: ``~0 << n`` for the clip range test, a
  thermometer mask for ``len``, and shifted masks for BFINS; the sign of BFEXT is selected by a
  32:1 mux at ``len - 1`` in parallel with the mask.
* Equality compares (CMPEQ/CMPNE) use an XOR and AND tree, not the adder.

od_mul
------

32 x 32 multiplier for MUL, MULH, MULHSU and MULHU, two stages (E1, E2), slot 1. Fully
pipelined: a new multiply may enter every cycle.

Ports:

===============  ======  ==================  ====================================================
port             dir     type                meaning
===============  ======  ==================  ====================================================
``clk_i``        in      ``logic``           clock
``rst_ni``       in      ``logic``           reset (only the E2 valid bit is reset)
``valid_i``      in      ``logic``           slot 1 in E1 holds a multiply (already masked with
                                             ``kill_e1`` by ``od_core``)
``op_i``         in      ``od_mul_op_e``     operation of the E1 multiply
``a_i``          in      ``word_t``          ``rs1`` after forwarding
``b_i``          in      ``word_t``          ``rs2`` after forwarding
``e1_adv_i``     in      ``logic``           E1 moves to E2 at the end of this cycle
``e2_adv_i``     in      ``logic``           E2 moves to W at the end of this cycle
``kill_e2_i``    in      ``logic``           E2 is discarded at the end of this cycle
``valid_o``      out     ``logic``           E2 holds a multiply; ``result_o`` belongs to it
``result_o``     out     ``word_t``          result of the E2 multiply (low or high word)
===============  ======  ==================  ====================================================

E1: both operands are extended to 33 bits (sign or zero per operand and operation), the
multiplier is recoded radix-4 Booth (17 digits), giving 17 partial products of 34 bits. Sign
extension is replaced by flipping each row's sign bit and adding one constant row; the
negation +1 bits form one more row. The 19 rows are reduced by the carry-save tree
``od_csa_tree`` (doc/common.rst: six levels of 3:2 compressors) to a sum
row and a carry row of 64 bits. These and the high/low select
are registered when ``e1_adv_i`` and ``valid_i`` (enable-driven datapath registers; they hold
while E2 is held because ``e1_adv_i`` is then low).

E2: one 64-bit carry-propagate add of the two rows and the word select; ``result_o`` is
combinational from the E2 registers and is registered into W by ``od_core``. A consumer in the
next bundle stalls one cycle (latency 2, forwarded from W).

``valid_o`` is set at ``e1_adv_i`` from ``valid_i``, cleared when ``kill_e2_i``, or when
``e2_adv_i`` without ``e1_adv_i``.

od_div
------

Iterative radix-2 restoring divider for DIV, DIVU, REM and REMU on operand magnitudes, with a
fixed latency of ``od_pkg::DIV_CYCLES`` = 34 cycles in E1, independent of the operands.

Ports:

===============  ======  ==================  ====================================================
port             dir     type                meaning
===============  ======  ==================  ====================================================
``clk_i``        in      ``logic``           clock
``rst_ni``       in      ``logic``           reset
``start_i``      in      ``logic``           E1 (slot 1) holds a divide; sampled only while the
                                             divider is idle, so ``od_core`` may hold it high for
                                             the whole E1 residence of the instruction
``op_i``         in      ``od_div_op_e``     operation, sampled with an accepted start
``a_i``          in      ``word_t``          dividend after forwarding, sampled with the start
``b_i``          in      ``word_t``          divisor after forwarding, sampled with the start
``e1_adv_i``     in      ``logic``           E1 moves to E2: the finished divide leaves
``cancel_i``     in      ``logic``           ``kill_e1``: abandon the divide in any cycle
``busy_o``       out     ``logic``           registered: a divide is accepted and not yet left
``done_o``       out     ``logic``           registered: ``result_o`` is final (cycle 34 onward)
``result_o``     out     ``word_t``          quotient or remainder, valid while ``done_o``
===============  ======  ==================  ====================================================

Cycle numbering, counting the cycle of the accepted start (``start_i`` while idle, no
``cancel_i``) as cycle 1:

* cycle 1: the operands are captured; the magnitudes ``|a|``, ``|b|`` (for the signed
  operations), the result signs and the divide-by-zero flag are registered;
* cycles 2 to 33: 32 iterations, one quotient bit each (one 33-bit trial subtraction per cycle);
* cycle 34: ``done_o`` is 1; ``result_o`` is the selected quotient or remainder after the sign
  fix-up (a conditional negation by incrementer, combinational from the registers). ``done_o``
  and ``result_o`` stay until ``e1_adv_i`` (the E1 stage may be held by a later stage).

The sequence (start, cancel, 32 iterations, done until E1 advances) is the common iteration
sequencer ``od_iter_ctrl`` (doc/common.rst) with ``Iters`` = 32 and no set-up cycle.
``od_core`` holds E1 while slot 1 holds a divide and ``done_o`` is 0; both are registered, so the
hold is registered-state based. ``busy_o`` is 1 from cycle 2 until the divide leaves E1 or is
cancelled.

Semantics (RV32M): divide by zero gives quotient all ones (DIV and DIVU) and remainder equal to
the dividend; the signed overflow ``-2^31 / -1`` gives quotient ``-2^31`` and remainder 0. Both
follow from the magnitude algorithm without an extra cycle: a zero divisor makes every trial
subtraction succeed (quotient all ones, remainder ``|a|``, which the remainder sign fix-up turns
back into ``a``); the divide-by-zero flag only suppresses the quotient negation. The overflow case
gives ``2^31 / 1`` on magnitudes, whose 32-bit quotient ``0x8000_0000`` needs no negation.

Cancellation: ``cancel_i`` in any cycle (including the start cycle and cycle 34) returns the
divider to idle at the end of that cycle; ``cancel_i`` has priority over ``start_i``. A start in
the next cycle is accepted (an interrupt flushes E1; the replayed divide restarts from cycle 1).

od_branch_file
--------------

Architectural state of the branch file, all written when instructions leave W:

* the eight static flags ``f0``..``f7``;
* per GPR the dynamic flags ``od_dflags_t`` (``z``, ``s``, ``v``), x0 reads ``z = 1, s = 0,
  v = 0`` and is never written;
* the CSRs ``odflags`` [7:0] (static flags) and ``odgprsat`` (V flags of x1..x31); it answers
  the reads of ``odflags`` as a whole, bits [11:8] being the accumulator V flags of ``od_mac``
  (``acc_v_i``).

Parameters: ``Cfg``; ``csr_rd_req_t``, ``csr_rd_rsp_t``, ``csr_wr_t`` (type parameters, defaults
the od_pkg CSR bus structs).

Ports:

====================  ====  ================================  =====================================
port                  dir   type                              meaning
====================  ====  ================================  =====================================
``clk_i``             in    ``logic``                         clock
``rst_ni``            in    ``logic``                         reset: all flags 0 (x registers:
                                                              ``z`` 1)
**static flags (W)**
``sf_we_i``           in    ``logic [NUM_SLOT-1:0]``          write of a compare or flag-logic
                                                              result that commits this cycle
``sf_idx_i``          in    ``sflag_idx_t [NUM_SLOT-1:0]``    flag index ``fd``
``sf_val_i``          in    ``logic [NUM_SLOT-1:0]``          value
**GPR flags (W)**
``gpr_we_i``          in    ``logic [2:0]``                   a GPR write commits this cycle
``gpr_waddr_i``       in    ``reg_idx_t [2:0]``               its register (x0 ignored)
``gpr_dflags_i``      in    ``od_dflags_t [2:0]``             its flags (z, s of the value, v)
**CSR bus**
``csr_rd_req_i``      in    ``csr_rd_req_t``                  E1 read request
``csr_rd_rsp_o``      out   ``csr_rd_rsp_t``                  hit for 0x800 and 0x801, read data
``csr_wr_i``          in    ``csr_wr_t``                      W write broadcast
``acc_v_i``           in    ``logic [NUM_ACC-1:0]``           committed accumulator V flags from
                                                              ``od_mac`` (``odflags`` [11:8])
**read ports (D)**
``sflags_o``          out   ``logic [NUM_SFLAG-1:0]``         committed static flags
``pr_idx_i``          in    ``reg_idx_t [NUM_SLOT-1:0]``      predicate register of each D slot
``pr_dflags_o``       out   ``od_dflags_t [NUM_SLOT-1:0]``    its committed dynamic flags
**predicates (E1)**
``pe_pred_i``         in    ``logic [NUM_SLOT-1:0][4:0]``     predicate field of each E1 slot
``e1_sflags_i``       in    ``logic [NUM_SFLAG-1:0]``         static flags as seen by E1 (forwarded)
``pe_dflags_i``       in    ``od_dflags_t [NUM_SLOT-1:0]``    forwarded dynamic flags of each slot's
                                                              predicate register
``pe_true_o``         out   ``logic [NUM_SLOT-1:0]``          the predicate holds
**flag logic (E1)**
``fl_op_i``           in    ``od_flog_op_e [NUM_SLOT-1:0]``   operation
``fl_fs1_i``          in    ``sflag_idx_t [NUM_SLOT-1:0]``    first source flag
``fl_fs2_i``          in    ``sflag_idx_t [NUM_SLOT-1:0]``    second source flag
``fl_result_o``       out   ``logic [NUM_SLOT-1:0]``          result bit (uses ``e1_sflags_i``)
====================  ====  ================================  =====================================

Write ordering. Ports of each write group are in program order: a higher port index is younger
and wins when two ports write the same flag or register in one cycle. For GPR dynamic flags
``od_core`` presents the writes of the two instructions leaving W in age order, and the dual
load's two writes on adjacent ports (rd_x before rd_y). A CSR write (serializing: alone in W) is
applied after the GPR flag write of the same instruction: ``csrrw x5, odgprsat, x6`` leaves the V
flag of x5 equal to bit 5 of x6. Writes to x0 are ignored on every port and in ``odgprsat``.

The read ports show committed state only (no write-through): ``od_core`` forwards the flags of
instructions in E1, E2 and W exactly as it forwards their values (the dynamic flags travel with
the result). A static-flag write and the flag logic in E1 read ``e1_sflags_i``, the forwarded
vector; both slots see the same vector because an instruction that reads a flag written by the
older instruction of its bundle does not pair with it.

Predicate evaluation, per slot, with ``p = pe_pred_i``:

* ``p = 00000``: true;
* ``p[4] = 1``: ``e1_sflags_i[p[2:0]] ^ p[3]``;
* ``p[4] = 0``: condition by ``p[2:0]`` on ``pe_dflags_i`` (001 ``z``, 010 ``s``, 011 ``v``,
  100 ``~z & ~s``) XOR ``p[3]``; the reserved codes (``01000``, ``0n101`` to ``0n111``) give
  false (decode has already made them illegal).

Flag logic: AND ``f[fs1] & f[fs2]``, OR, XOR, ANDN ``f[fs1] & ~f[fs2]``, ORN
``f[fs1] | ~f[fs2]``, SET 1, CLR 0, MOV ``f[fs1]``, over ``e1_sflags_i``.

CSR access. ``odflags`` reads ``{20'b0, acc_v_i[3:0], f[7:0]}``; a write takes [7:0] here, and
``od_mac``, which holds the accumulator V flags, takes [11:8] from the same write broadcast (one
responder per CSR number, so the read is merged here). The accumulator dynamic flags are not
branch-file state: Z and S are functions of the 40-bit values and V is stored in ``od_mac``,
whose predicate port gives ``od_core`` the flags of an accumulator predicate register in E1.
``odgprsat`` reads the V flags of x31..x1 with bit 0 zero; a write sets the V flags of x1..x31
and leaves Z and S unchanged.

Shadow stack: ``ss_sflags_o``, ``ss_gpr_z_o``, ``ss_gpr_s_o``, ``ss_gpr_v_o`` are the committed
static flags and the z, s, v flags of x1..x31 (bit 0, x0, is 0), the ``sflags``, ``gpr_z``,
``gpr_s`` and ``gpr_v`` fields of ``od_trap``'s ``ctx_i`` (the accumulator V flags come through
``od_mac``). ``ss_restore_i`` (``od_trap.ctx_restore_o``, the W cycle of the returning MRET) loads
them from ``ss_sflags_i`` and the three ``ss_gpr_*_i`` vectors at the end of the cycle; it is
applied after every other write of the cycle, and no flag write commits beside it (asserted: the
MRET is alone in W and writes no register or flag). Bit 0 of the restored vectors is ignored.

Verification
------------

``dv/unit/exec`` holds a self-checking Verilator test of ``od_alu`` (all SIMD and RV operations),
``od_mul`` and ``od_div`` against a C++ model written from the instruction-set page: directed
corner cases and random operands on fixed seeds; ``dv/unit/exec/run.sh`` builds and runs it and
ends with ``N passed, M failed``.
