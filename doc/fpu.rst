Floating-point unit
===================

This page is the microarchitecture of ``rtl/fpu``: the floating-point unit ``od_fpu`` of slot 1,
which executes the RV32F arithmetic, compare, classify, convert and move instructions in IEEE 754
binary32, and owns the ``fflags``, ``frm`` and ``fcsr`` CSRs. FLW and FSW are slot-0 loads and
stores of the load-store unit; they only read or write the FPR file. The instruction semantics are
those of the RISC-V unprivileged specification, chapter "F" Standard Extension for
Single-Precision Floating-Point (version 2.2, with the IEEE 754-2019 minimumNumber and
maximumNumber semantics of FMIN and FMAX); the numerical rules are IEEE 754-2019. ``od_fpu_pkg``
(``rtl/fpu/od_fpu_pkg.sv``) holds the types, the latency constants and the request builder;
``rtl/fpu/fpu.f`` lists the files of the folder in dependency order.

This page is the specification the FPU unit testbench is written from: the port list, the request
encoding, the stage occupancy rules, the latencies, the CSR behaviour and the arithmetic rules
below are normative for ``od_fpu``.

Files
-----

=========================  =========================================================================
file                       content
=========================  =========================================================================
``od_fpu_pkg.sv``          operation and rounding-mode encodings, request struct, latency
                           constants, request builder and decode helpers, carry-save functions
``od_fpu.sv``              top: request decode, operand substitution, stage valid bits and records,
                           result multiplexers, fflags/frm/fcsr, clock gates
``od_fpu_classify.sv``     class of one operand (zero, subnormal, normal, infinity, NaN kinds) and
                           its unpacked significand and exponent
``od_fma.sv``              fused multiply-add front part: E1 product tree and addend alignment,
                           E2 addition; the window handed to the rounder
``od_fpu_round.sv``        W normalization (leading-zero count, limited left shift) and FW
                           rounding, overflow, tininess and flags
``od_fdivsqrt.sv``         iterative divide and square root (radix-2 digit recurrence)
``od_fpu_cmp.sv``          FEQ, FLT, FLE, FMIN, FMAX
``od_fpu_cvt.sv``          FCVT.W.S / FCVT.WU.S (E1 shift, E2 rounding and saturation) and the
                           integer operand of FCVT.S.W / FCVT.S.WU
``od_fpu_bfdot.sv``        BFDOT: E1 products, term order and shifts, E2 alignment and
                           three-term sum, W window selection (section BF16 operations)
``od_fpu_bfcvt.sv``        BFCVT.BF16.S and BFCVT.S.BF16 and the special results of BFDOT (E1)
=========================  =========================================================================

Stages and latencies
--------------------

The FPU follows the core stages E1, E2 and W and adds one stage after W, called FW (floating-point
write), which every instruction with an FPR destination passes through one cycle after it
committed at W. FW is not held by any stall: an instruction in FW always leaves it at the end of
the cycle. Because FP instructions raise no exception, an instruction that committed at W always
completes in FW; later completion stays precise.

==========  ========================================================================================
stage       work (estimated depth at the ASAP7 slow corner, 2.5 ns cycle)
==========  ========================================================================================
E1          operand unpack (class, hidden bit, effective exponent) behind the core's forwarding
            multiplexer (0.2 ns + 0.3 ns). FMA: 24 x 24 AND array of 24 partial products
            reduced by the carry-save tree ``od_csa_tree`` of the common cells (seven levels of
            3:2 compressors) to two 48-bit rows (1.1 ns); in
            parallel the alignment distance ``ea + eb - ec - 100`` (0.4 ns) and the right shift
            of the addend significand into the 76-bit window by the distance's low seven bits
            (0.5 ns), beside it the sticky bit of the bits shifted out, decoded from the distance
            (0.3 ns); operand specials (NaN, infinity, invalid). FCVT.S.W(U):
            absolute value of the integer (0.9 ns). FCVT.W(U).S: right shift of the significand to
            the integer position with guard and sticky (0.7 ns). Compares, min/max, sign injection,
            classify, moves: complete (0.8 ns for the magnitude compare). FDIV/FSQRT: the
            iterative unit holds E1 (below).
E2          FMA: one 3:2 compressor of the two product rows and the (inverted for an effective
            subtraction) aligned addend, then one 77-bit compound adder that gives ``sum`` and
            ``sum + 1`` side by side (two carry chains, 0.8 ns) and the selection of the
            magnitude and the sign (0.2 ns).
            FCVT.W(U).S: rounding increment with the conditional negation folded in, saturation
            (1.2 ns). GPR results leave here.
W           normalization: 76-bit leading-zero count (0.6 ns), the shift amount limited so that the
            exponent does not drop below the minimum (0.3 ns), 76-bit left shift (0.7 ns); the
            exponent before rounding.
FW          sticky OR of the bits below the guard bit (0.3 ns), rounding decision (0.2 ns), one
            31-bit increment of the packed exponent and fraction (0.9 ns), overflow and special
            results, flags, the tininess check after rounding (0.3 ns). The FPR file is written at
            the end of FW.
==========  ========================================================================================

Latency is counted as the issue distance: a dependent instruction may enter E1 ``L`` cycles after
its producer entered E1 (``L = 1`` is back to back). The constants are in ``od_fpu_pkg``.

===============  ========================  =========================================================
result           latency ``L``             operations
===============  ========================  =========================================================
FPR              ``FPU_LAT_FPR`` = 4       FADD.S, FSUB.S, FMUL.S, FMADD.S, FMSUB.S, FNMSUB.S,
                                           FNMADD.S, FCVT.S.W, FCVT.S.WU, FSGNJ.S, FSGNJN.S,
                                           FSGNJX.S, FMIN.S, FMAX.S, FMV.W.X, BFDOT, BFCVT.S.BF16:
                                           written at the end of FW, forwarded from ``fpr_fwd_*``
                                           (FW + 1)
GPR              ``FPU_LAT_GPR`` = 2       FEQ.S, FLT.S, FLE.S, FCLASS.S, FMV.X.W, FCVT.W.S,
                                           FCVT.WU.S, BFCVT.BF16.S: result at the end of E2 (a
                                           ``late`` writer, like MUL)
FPR, iterative   E1 occupancy              FDIV.S, FSQRT.S: like the FPR class once the unit is done
                 ``FPU_DS_CYCLES`` = 30,
                 then 4 from the last E1
                 cycle
===============  ========================  =========================================================

So an FMA-class instruction entering E1 in cycle ``t`` is in E2 in ``t+1``, W in ``t+2`` (it
commits), FW in ``t+3`` (FPR write at the end of the cycle) and its consumer may be in E1 in
``t+4``. All instructions with an FPR destination have the same latency, so FP results are
written in program order through one port and two FP instructions never write out of order. The
latency of every operation is fixed and independent of the operands: subnormal operands and
results, NaNs, infinities and zeros take the same cycles. The throughput of the pipelined
operations is one per cycle; a new FDIV or FSQRT can start in the cycle after the previous one
left E1.

Ordering with FLW: an FLW is in W in the same cycle as an FP instruction issued one cycle before
it is in FW. If both write the same FPR in that cycle, the FLW is the younger one and its write
wins (FPR file port priority: FW write lowest). No other FPR write-after-write overlap exists.

Architectural state
-------------------

The unit owns ``fflags`` (0x001, bits [4:0] = NV, DZ, OF, UF, NX from bit 4 down to bit 0),
``frm`` (0x002, bits [2:0]) and ``fcsr`` (0x003, bits [7:5] = frm, [4:0] = fflags). Other bits read
0 and ignore writes. ``frm`` holds any 3-bit value written; the reserved values 5 and 6 and 7 are
stored as written, and an instruction with a dynamic rounding mode while ``frm`` holds one of
them is an illegal instruction (decided by decode with ``frm_o``). Both reset to 0. The FPRs
themselves are in ``od_fpr_file`` (in ``od_core_id``, the register file of the FP side); FPR
values are not reset.

``mstatus.FS`` and ``SD`` follow the RISC-V privileged specification; ``od_csr`` holds them and the
Registers page, section Standard CSRs, is normative for them. In short: FS resets to Off (00); all
four values can be written; while FS is Off every F instruction (FLW, FSW and their compressed
forms included) and every access of ``fflags``, ``frm`` and ``fcsr`` is an illegal instruction;
FS becomes Dirty (11) when an FPU instruction (every OP-FP and FMADD-family instruction, GPR
destination or not), an FLW, or a CSR write of ``fflags``, ``frm`` or ``fcsr`` commits; FSW and CSR
reads leave it unchanged; ``SD`` (bit 31) reads ``FS == 11``. ``misa`` reports F.

fflags accumulation: every FP operation has a flag set of its own (table of the arithmetic
section). It is ORed into ``fflags`` when the instruction completes architecturally:

* GPR-destination operations (FEQ, FLT, FLE, FCLASS, FMV.X.W, FCVT.W(U).S): when the instruction
  leaves W committing (``w_adv_i & commit_i``);
* FPR-destination operations (including FDIV and FSQRT): at the end of their FW cycle; an
  instruction is in FW only if it committed at W.

Flags of an instruction that is killed, or that leaves W without committing, are never
accumulated. A CSR write of ``fflags`` or ``fcsr`` (serializing: E1, E2 and W were empty when it
issued, and nothing younger has issued) never coincides with an accumulation; if both happened in
one cycle the CSR write would win (asserted not to happen). The flags stay set until software
clears them; the FPU never clears a flag.

Arithmetic
----------

Formats and special values:

* binary32 only; there is no D extension, so there is no NaN boxing: every FPR holds 32 bits and
  every operand is taken as it is.
* Canonical NaN ``0x7FC0_0000``: every operation that produces a NaN from arithmetic (FADD to
  FSQRT, FMIN/FMAX with two NaN operands) returns it; input NaN payloads are never propagated.
  FSGNJ*, FMV.X.W and FMV.W.X move bits and never change a NaN.
* A signaling NaN has exponent 0xFF, a nonzero fraction and fraction bit 22 clear; a quiet NaN
  has fraction bit 22 set.
* Subnormal operands and results are handled in hardware with the full precision; there is no
  flush-to-zero mode and no extra cycle.

Rounding modes (``od_fpu_rm_e``, the instruction's ``rm`` field): RNE (000, to nearest, ties to
even), RTZ (001, toward zero), RDN (010, toward minus infinity), RUP (011, toward plus infinity),
RMM (100, to nearest, ties away from zero); DYN (111) takes ``frm``. The request always carries a
resolved mode 0 to 4: ``od_core`` resolves DYN from ``frm_o`` (``fpu_req_from_instr`` does it).
Operations without rounding ignore ``rm`` (the request builder sets it to 0 for them).

Rounding: the exact result is rounded once to 24 significant bits (FMADD family: one rounding of
the exact ``a*b+c``), with the exponent range of binary32:

* overflow (rounded magnitude with unbounded exponent above the largest finite value): OF and NX;
  the result is infinity for RNE and RMM, for RUP when positive and for RDN when negative, else
  the largest finite value ``0x7F7F_FFFF`` with the result's sign;
* tininess is detected after rounding, as RISC-V specifies: the result is tiny when its nonzero
  value rounded to 24 bits with an unbounded exponent range is below ``2^-126`` in magnitude.
  UF is set when the result is tiny and inexact (so a value just below ``2^-126`` that rounds to
  ``2^-126`` at 24 bits sets no UF, even though the subnormal-precision rounding gives the
  same number); an exact tiny result sets no flag;
* NX when the rounded result differs from the exact one (including overflow);
* an exact zero sum ``x + (-x)`` (and ``0 + (-0)``) is +0 in every mode except RDN, where it is
  -0; the sum of two zeros of the same sign keeps that sign; a nonzero result that rounds to zero
  keeps the sign of the exact result.

Per operation (``a`` = rs1, ``b`` = rs2, ``c`` = rs3; "NaN" means the canonical NaN):

=======================  ===========================================================================
operation                result and flags
=======================  ===========================================================================
FADD, FSUB               ``a + b``, ``a - b``. NV (NaN) for an sNaN operand or the sum of
                         infinities of opposite sign; a NaN operand gives NaN. OF, UF, NX.
FMUL                     ``a * b``. NV (NaN) for an sNaN or ``0 * inf``. OF, UF, NX.
FMADD, FMSUB,            ``a*b + c``, ``a*b - c``, ``-(a*b) + c``, ``-(a*b) - c``, one rounding. NV
FNMSUB, FNMADD           (NaN) for an sNaN, for ``0 * inf`` even when ``c`` is a quiet NaN, and for
                         an infinite product plus an infinite addend of opposite effective sign.
                         OF, UF, NX.
FDIV                     ``a / b``. NV (NaN) for an sNaN, ``0/0``, ``inf/inf``; DZ (infinity, sign
                         ``sa ^ sb``) for a finite nonzero ``a`` over zero; ``inf / x`` infinity,
                         ``x / inf`` and ``0 / x`` zero, exact and without flags. OF, UF, NX.
FSQRT                    ``sqrt(a)``. NV (NaN) for an sNaN and for any ``a < 0`` other than -0
                         (including -inf); ``sqrt(-0) = -0``, ``sqrt(+inf) = +inf``. NX (the result
                         is never tiny and never overflows).
FSGNJ, FSGNJN, FSGNJX    ``{b[31], a[30:0]}``, ``{~b[31], a[30:0]}``, ``{a[31]^b[31], a[30:0]}``. No
                         flags, NaNs unchanged.
FMIN, FMAX               the smaller / larger operand, ``-0 < +0``; one NaN operand: the other
                         operand; two NaN operands: NaN. NV when either operand is an sNaN. No
                         other flag.
FEQ                      1 when ``a = b`` (``+0 = -0``), else 0; 0 when either is NaN. NV only
                         for an sNaN operand (quiet compare).
FLT, FLE                 1 when ``a < b`` / ``a <= b``; 0 when either is NaN. NV for any NaN
                         operand (signaling compare).
FCLASS                   one-hot 10-bit mask in bits [9:0], bits [31:10] zero: 0 -inf, 1 negative
                         normal, 2 negative subnormal, 3 -0, 4 +0, 5 positive subnormal,
                         6 positive normal, 7 +inf, 8 sNaN, 9 qNaN. No flags.
FCVT.W.S, FCVT.WU.S      ``a`` rounded to an integer by ``rm``; saturation table below.
FCVT.S.W, FCVT.S.WU      the signed / unsigned integer ``x[rs1]`` rounded to binary32; NX when
                         inexact; ``0`` gives +0.
FMV.X.W                  ``x[rd] = f[rs1]`` bit for bit. No flags.
FMV.W.X                  ``f[rd] = x[rs1]`` bit for bit. No flags.
=======================  ===========================================================================

FCVT.W.S and FCVT.WU.S (``r`` = ``a`` rounded to an integer by ``rm``, unbounded):

=============================  ==================  ==================  ==========================
input                          FCVT.W.S            FCVT.WU.S           flags
=============================  ==================  ==================  ==========================
``r`` in range                 ``r``               ``r``               NX when ``a`` not integral
NaN (either kind)              ``0x7FFF_FFFF``     ``0xFFFF_FFFF``     NV
+inf, or ``r`` above range     ``0x7FFF_FFFF``     ``0xFFFF_FFFF``     NV
-inf, or ``r`` below range     ``0x8000_0000``     ``0x0000_0000``     NV
=============================  ==================  ==================  ==========================

The range is ``[-2^31, 2^31 - 1]`` for W and ``[0, 2^32 - 1]`` for WU; it is tested on the
rounded value, so FCVT.WU.S of -0.3 with RNE gives 0 with NX only, and of -0.7 gives 0 with NV.
NX is never set together with NV.

Datapath
--------

Operand substitution (E1, by the registered operation): FADD computes ``a * 1.0 + b``, FSUB
``a * 1.0 + (-b)``, FMUL ``a * b + z`` where ``z`` is a zero with the product's sign (so a zero
product keeps its sign in every rounding mode). FMSUB, FNMSUB and FNMADD invert the addend sign,
the product sign, or both.

Fused multiply-add window. The significands are the 24-bit integers ``m`` (hidden bit
``exp != 0``) with the effective exponents ``e = max(exp, 1)``. The product ``ma * mb`` stays in
carry-save form (two rows whose sum is the product exactly: every partial product is
non-negative, so the rows never wrap). The sum is formed in a 76-bit window ``[75:0]``: the
product occupies ``[49:2]``; the addend's significand sits at ``[75:52]`` for an alignment
distance ``sh = ea + eb - ec - 100`` of 0 and moves right by ``sh``; the bits that leave the window
form the addend sticky bit. The shifter takes the low seven bits of ``sh`` (a distance of 76 to 127
leaves no addend bit in the window, one of 128 or more clears it), and the sticky bit is decoded
from ``sh`` beside it: addend bit ``i`` leaves the window when ``sh > 52 + i``, every bit when
``sh >= 128``. When ``sh < 0``, or the product is zero, the addend
stays at ``[75:52]`` and the product is replaced by its sticky value (bit 0 set when the product is
nonzero): it is then smaller than a quarter of the addend's last bit. The two bits below the
product and the two-bit gap above it keep the guard bit inside the window in every case, including
one subnormal multiplicand (both subnormal always gives ``sh < 0``). An effective subtraction adds
the inverted addend with a carry-in of 1 unless the addend sticky bit is set; the compound adder's
``sum`` and ``sum + 1`` give the magnitude (``~sum`` when the result is negative) without a
negation behind the sum. ``sum + 1`` has a carry chain of its own beside that of ``sum`` (a carry-in
of one, written as the difference with the complement of the second row), never an increment of
``sum``. The biased exponent of window bit 0 is ``ea + eb - 175`` (or ``ec - 75`` in the
``sh < 0`` case).

Normalization and rounding (shared by the FMA class, FCVT.S.W(U), FDIV and FSQRT, which all hand a
window, the exponent of its bit 0, a sticky bit and a sign to E2): the leading-zero count ``lz``
of the window is compared with the limit ``Eb + 74`` (the shift that gives the minimum exponent,
never negative by construction), and the window is shifted left by the smaller. Bit 75 is then
the hidden bit (0 for a subnormal or zero result), ``[74:52]`` the fraction, bit 51 the guard
bit and bits ``[50:0]`` with the sticky bit the rest. The rounding increment is added to the
packed ``{exponent, fraction}`` so that a carry moves a subnormal to the minimum normal and the
largest normal to overflow. The tininess test repeats the rounding decision one bit lower
(``[74:51]``, guard bit 50).

FCVT.S.W(U) places ``|x|`` at window ``[75:44]`` (bit 44 has the exponent 127). FDIV and FSQRT
place a 27-bit quotient or root with its leading one at bit 26 or 25 at ``[26:0]``.

Divide and square root (``od_fdivsqrt``): iterative, one result bit per cycle, a fixed
``FPU_DS_CYCLES`` = 30 cycles in E1 for every operand:

* cycle 1: the accepted start (``req_i.valid``, a divide or square root, the unit idle, no
  ``kill_e1_i``) captures the operands, the operation and the special cases;
* cycle 2: both significands are normalized (leading-zero count and left shift of subnormals,
  exponent adjusted), the result exponent and sign are formed;
* cycles 3 to 29: 27 iterations of the restoring recurrence: FDIV produces the quotient bits of
  ``ma / mb`` with weights ``2^0`` to ``2^-26`` (a 26-bit trial subtraction per cycle); FSQRT
  the root bits of the significand (doubled for an odd exponent) with weights ``2^0`` to
  ``2^-26`` (a 30-bit trial subtraction per cycle); the remainder being nonzero is the sticky bit;
* cycle 30: ``ds_done_o`` is 1 and the window is presented; the instruction leaves E1 with the
  next ``e1_adv_i`` and is rounded in W and FW like an FMA.

Special operands (NaN, zero, infinity, negative square root) run the same 30 cycles; their result
is selected in FW. The sequence (start, cancel, set-up, 27 iterations, done until E1 advances) is
the common iteration sequencer ``od_iter_ctrl`` (doc/common.rst) with ``Iters`` = 27 and one
set-up cycle.

BF16 operations
---------------

BFDOT, BFCVT.BF16.S and BFCVT.S.BF16 (Instruction set page, *BF16 operations*, present when
``Cfg.bf16_en``) are slot-1 FP instructions of this unit. They round by ``frm`` (the request
carries it resolved: ``fpu_req_from_instr`` and ``od_core_fp`` give these operations ``frm``,
never the instruction's ``funct3``). Operations and operands:

==================  ==========================================================================
operation           request
==================  ==========================================================================
``FOP_BFDOT``       ``a = x[rs1]``, ``b = x[rs2]`` (GPRs, packed BF16), ``c = f[rd]`` (FPR,
                    read and written); ``rd`` is the destination FPR
``FOP_BFCVT_BS``    BFCVT.BF16.S: ``a = f[rs1]``, ``b = f[rs2]``; GPR destination ``rd``
``FOP_BFCVT_SBL``   BFCVT.S.BF16 of ``x[rs1][15:0]`` (``[24:20]`` = 0): ``a = x[rs1]``
``FOP_BFCVT_SBH``   BFCVT.S.BF16 of ``x[rs1][31:16]`` (``[24:20]`` = 1): ``a = x[rs1]``
==================  ==========================================================================

Latencies and rate: BFDOT and BFCVT.S.BF16 are FPR results (``FPU_LAT_FPR`` = 4, written at the
end of FW in issue order with every other FPR result); BFCVT.BF16.S is a GPR result at the end of
E2 (``FPU_LAT_GPR`` = 2). All three issue one per cycle, in any mix with the other pipelined
operations, and their latency does not depend on the operands. Back-to-back BFDOTs into one ``fd``
wait for the FPR (four cycles apart); with four accumulating FPRs a BFDOT issues every cycle.

Flags: BFDOT's NV (special cases below) and OF, UF, NX (from its one rounding); BFCVT.BF16.S the OR
of the flags of its two conversions; BFCVT.S.BF16 NV for a signaling NaN only. They are accrued
like those of the other operations of their destination kind (FPR results in FW, the GPR result
at the W commit), and each sets ``mstatus.FS`` Dirty when it commits. A predicated-off
instruction (``pred_off_i`` in E1, registered with the instruction) passes E2 and W like the
others but writes nothing: no FW write, no flag accrual, no FS Dirty.

Conversions (``od_fpu_bfcvt``, E1, results in the E2 record as bypass values):

* BFCVT.S.BF16: ``{h, 16'h0}`` of the selected half ``h``; a NaN gives ``0x7FC0_0000``, NV when it
  is signaling. Exact otherwise (subnormal BF16 values are subnormal singles).
* BFCVT.BF16.S, per single ``x``: BF16 and binary32 have the same exponent field, so the
  conversion rounds the 31-bit ``{exponent, fraction}`` at fraction bit 16: guard bit ``x[15]``,
  sticky ``x[14:0]``, the increment of the rounding mode added to ``x[30:16]`` (a carry moves a
  subnormal to the minimum normal and ``0x7F7F`` plus one to overflow). Overflow (exponent field
  ``0xFF`` after the increment) gives infinity or ``0x7F7F`` with the sign by the rounding mode,
  with OF and NX. NX when ``x[15:0] != 0``; UF when the result is tiny and inexact, tininess
  after rounding as in the rounder: an exponent field of 0 is tiny unless ``x[22:15]`` are all
  ones and rounding at fraction bit 15 (guard ``x[14]``) carries. Infinities convert exactly; a
  NaN gives ``0x7FC0``, NV when signaling. Two 15-bit increments in parallel (0.7 ns).

BFDOT terms. ``V = c + p1 + p2`` with ``p1 = a.hi * b.hi`` and ``p2 = a.lo * b.lo``. A BF16 value
has the significand ``m`` = ``{exp != 0, frac}`` (8 bits) and the effective exponent
``max(exp, 1)``; subnormal inputs are not normalized. Each product is the exact 16-bit integer
``ma * mb`` (E1: an 8 x 8 AND array in ``od_csa_tree`` and a 16-bit adder, 0.8 ns). Each term has
a *top exponent* ``Q``, the biased exponent of its field's top bit: ``Q = exp_c`` (effective) for
``c`` with its 24-bit field, ``Q = ea + eb - 126`` for a product with its 16-bit field. ``Q`` is
an upper bound of the term (``|t| < 2^(Q - 126)``); a normal ``c`` is at least ``2^(Q - 127)``, a
product with at most one subnormal factor at least ``2^(Q - 135)``. Zero terms take no part in
the order below and add nothing.

Order and shifts (E1), alignment (E2). The differences of ``Q`` of every ordered pair of terms
are formed directly from the exponent fields (three- and four-input adds, all six in parallel,
0.5 ns); with the zero flags their signs give the order ``A >= B >= C`` of the terms (ties:
``c``, then ``p1``, then ``p2``) and ``g = Q_A - Q_B``. The sum is formed in the 76-bit window of
the multiply-add (bit 75 on top): the reference term's field top sits at bit 73, each other term
is shifted right by its ``Q`` distance to the reference (clamped at 74, which already shifts any
field out), and the bits that leave bit 0 form that term's out bit. Every candidate distance
(the six differences and each term's distance to the floor reference below) is clamped in
parallel with the order, so E1 ends with the selection of each term's shift by the order and the
mode; the shifts themselves are done in E2. One of four modes is chosen, each placing at most
one term partly or wholly below bit 0:

======  ======================================  ==============================================
mode    condition                               window
======  ======================================  ==============================================
far     ``c != 0``, ``B != 0``, ``g >= 49``     reference ``B``; ``A`` is left out; the sum is
                                                ``Y = B + C``
floor   ``c = 0`` and ``Q_A < -1``              reference ``F = -1`` (every term shifted by
                                                ``F - Q``), so that the left-shift limit of
                                                the normalizer is not negative
tiny    floor with ``Q_A < -57``                reference ``A``: only the sign of ``V`` and
                                                whether it is zero are used
normal  otherwise                               reference ``A``
======  ======================================  ==============================================

In normal mode ``B`` always fits (``g <= 48``: its field ends at bit 2 or higher), so only ``C``
can have an out bit; with ``c = 0`` only two terms exist, and in floor mode ``A`` fits (its
shift is at most 56). A term below the reference sign is inverted (one's complement); the value
below bit 0 of the one term with an out bit is kept as the floor of the sum plus a sticky
fraction, exactly as the multiply-add keeps its addend: the E2 carry-in rules (below) make the
77-bit sum the floor ``X`` of the signed sum and give ``X - 1`` where the magnitude needs it. The
signs are taken relative to the reference term (``A``, or ``B`` in far mode).

The E2 record holds the terms unshifted: the significand of ``c`` and the two exact products, each
term's clamped shift, the excluded terms (zero, or ``A`` in far mode) and the inverted ones, the
one-hot selects of ``A`` and of the alternative window's term with that window's shift, ``Q_A``,
the alternative window's reference and the mode bits.

E2: each field is shifted into the window (an excluded term is zero) and its out bit is decoded
from the same shift beside the shifter (field bit ``i`` leaves bit 0 when the shift exceeds
``50 + i``), 0.5 ns; in parallel the alternative window (below), the decremented field of ``A``
and the exponents of the two references. Then one 3:2 compressor of the three rows (the carry
row's free bit 0 takes one +1: the inverted term without an out bit when an out bit exists, else
1 when two terms are inverted), the compound adder of the multiply-add's kind (``sum``,
``sum + 1``; ``sum + 1`` is the floor when no out bit exists and a term is inverted), magnitude
``~sum`` for a negative result, else the floor (0.9 ns). Then two zero detects of the magnitude:
all 76 bits, and bits ``[75:30]`` (0.3 ns).

W: the window for ``od_fpu_round`` is selected from registered values (0.2 ns before the
normalizer's leading-zero count):

* normal: the sum, its sticky bit (the out bit), the exponent of the reference. If ``Q_A >= 50``,
  an out bit exists and bits ``[75:30]`` are zero, ``A + B`` cancelled exactly: ``V = C``, and
  the window is ``C`` alone, placed at bit 73 with the reference ``max(Q_C, F)`` (its own out
  bit as sticky), which E2 forms with a fourth shifter. (Otherwise ``A + B`` is either 0 or at
  least ``2^41`` window units while ``C < 2^23`` units, so the detect cannot mistake one for the
  other; below ``Q_A = 50`` the window already reaches the binary32 subnormal rounding position
  and the sum is correct as it stands.)
* far: ``|Y| < 2^26`` window units, below every rounding position of ``A`` (whose guard bit is at
  window bit 40 or higher), so ``V`` rounds like ``A`` plus or minus a tiny amount: the window
  is ``A`` alone at bit 73 and exact when ``Y = 0``; ``A`` with sticky when ``Y`` has the sign of
  ``A``; else ``A - 1`` (window units: the decremented field with ones below it) with sticky.
* tiny: ``|V| < 2^-183``: an empty window with sticky ``V != 0`` and the sign of ``V`` at the floor
  reference, so the rounder returns a zero or the smallest subnormal by the mode, with UF and NX.
* an exact zero sum (magnitude 0, no out bit) of nonzero terms is ``+0``, or ``-0`` under RDN.

Special results (``od_fpu_bfcvt``, E1, bypass like the multiply-add's): any NaN among the five
inputs gives the canonical NaN, NV when one of them is signaling; NV and NaN for ``inf * 0`` in
either product, and for two infinite terms (products of non-NaN factors, or ``c``) of opposite
signs even when another input is a quiet NaN; otherwise an infinite term gives that infinity;
three zero terms give the zero of their common sign, else ``+0`` (``-0`` under RDN).

Stage depth estimates at the slow corner (2.5 ns): E1 0.2 ns forwarding, 0.2 ns unpack, 0.5 ns
differences, 0.3 ns order and mode, 0.1 ns shift select (1.3 ns; the products are ready after
1.2 ns); E2 0.5 ns shifters, 0.9 ns compressor, compound adder and magnitude, 0.3 ns zero
detects (1.7 ns); W 0.2 ns in front of the shared 1.6 ns normalization; FW the shared rounder. The BF16
records (E2: the three fields, shifts, selects, exponents and mode bits; W: the magnitude, the
alternative window, the decremented ``A`` field, the exponents and the detects) load only for
BFDOT and use the clock gates of the FMA's records.

Ports
-----

Parameters: ``Cfg`` (``od_pkg::od_cfg_t``, checked with ``od_cfg_check``); type parameters
``fpu_req_t`` (default ``od_fpu_pkg::od_fpu_req_t``), ``csr_rd_req_t``, ``csr_rd_rsp_t`` and
``csr_wr_t`` (defaults the ``od_pkg`` CSR bus structs). Each type parameter must have the width of
its default (checked at elaboration).

=====================  ===  =====================  =================================================
port                   dir  type                   meaning
=====================  ===  =====================  =================================================
``clk_i``              in   ``logic``              clock
``rst_ni``             in   ``logic``              asynchronous reset, active low
``test_en_i``          in   ``logic``              scan enable: the unit's clock gates stay on
*pipeline control*
``e1_adv_i``           in   ``logic``              E1 moves to E2 at the end of the cycle
``e2_adv_i``           in   ``logic``              E2 moves to W
``w_adv_i``            in   ``logic``              W leaves (commit or trap)
``kill_e1_i``          in   ``logic``              the slot-1 instruction in E1 is discarded; also
                                                   cancels a divide or square root in any cycle
``kill_e2_i``          in   ``logic``              the slot-1 instruction in E2 is discarded
``commit_i``           in   ``logic``              the slot-1 instruction in W commits (with
                                                   ``w_adv_i``)
``pred_off_i``         in   ``logic``              the E1 instruction is predicated off (late;
                                                   registered with it: no FPR write, no flags)
*E1 request*
``req_i``              in   ``fpu_req_t``          slot-1 FP instruction in E1 with its operands
                                                   after forwarding (not masked with the kills)
``e1_hold_o``          out  ``logic``              E1 must not advance: ``req_i`` is an FDIV or
                                                   FSQRT whose result is not ready
                                                   (``req_i.valid`` and the op, and not
                                                   ``ds_done_o``; registered-state based)
``ds_busy_o``          out  ``logic``              registered: a divide or square root is accepted
                                                   and has not left E1 (cycle 2 onward)
``ds_done_o``          out  ``logic``              registered: its result is ready (cycle 30 until
                                                   ``e1_adv_i`` or ``kill_e1_i``)
*E2 GPR result*
``e2_valid_o``         out  ``logic``              registered: E2 holds an FP instruction
``e2_gpr_o``           out  ``logic``              registered: it has a GPR destination
``e2_result_o``        out  ``word_t``             its GPR result (0 when ``e2_gpr_o`` is 0)
``e2_fflags_o``        out  ``logic [4:0]``        its flags (0 when ``e2_gpr_o`` is 0)
*FW FPR result*
``fpr_we_o``           out  ``logic``              registered: FW holds a committed FP instruction
                                                   with an FPR destination; the FPR file writes at
                                                   the end of the cycle
``fpr_waddr_o``        out  ``reg_idx_t``          registered: its destination FPR
``fpr_wdata_o``        out  ``word_t``             its result (late in the cycle: not for the D
                                                   read write-through)
``fpr_fflags_o``       out  ``logic [4:0]``        its flags (0 when ``fpr_we_o`` is 0)
``fpr_fwd_we_o``       out  ``logic``              registered copy of ``fpr_we_o`` of the previous
                                                   cycle: E1 forwarding source
``fpr_fwd_idx_o``      out  ``reg_idx_t``          its FPR
``fpr_fwd_data_o``     out  ``word_t``             its value
*status*
``busy_o``             out  ``logic``              registered: E2, W or FW holds an FP instruction
                                                   or a divide or square root is running
``frm_o``              out  ``logic [2:0]``        committed ``frm`` (dynamic rounding mode)
``fflags_o``           out  ``logic [4:0]``        committed ``fflags``
*CSR bus*
``csr_rd_req_i``       in   ``csr_rd_req_t``       CSR read in E1 (``hit`` decoded from the number,
                                                   independent of ``re``)
``csr_rd_rsp_o``       out  ``csr_rd_rsp_t``       ``hit`` and data for 0x001, 0x002, 0x003
``csr_wr_i``           in   ``csr_wr_t``           CSR write at W (the value after the CSR
                                                   operation, computed by ``od_core``)
=====================  ===  =====================  =================================================

Every output is a function of registered state except ``e1_hold_o`` (from ``req_i``, itself the
core's D/E1 register, and ``ds_done_o``), ``csr_rd_rsp_o`` (from ``csr_rd_req_i``) and the late
``e2_result_o``, ``e2_fflags_o``, ``fpr_wdata_o`` and ``fpr_fflags_o`` (combinational from the
E2 and FW registers); none depends on ``kill_e1_i``, ``kill_e2_i`` or ``commit_i``.

Request struct
--------------

``od_fpu_pkg::od_fpu_req_t`` (packed, in this order):

==========  ===================  ==========================================================
field       type                 meaning
==========  ===================  ==========================================================
``valid``   ``logic``            slot 1 in E1 holds an FP instruction (FLW/FSW excluded)
``op``      ``od_fpu_op_e``      operation (table below)
``rm``      ``od_fpu_rm_e``      resolved rounding mode, RNE to RMM (never DYN)
``rd``      ``reg_idx_t``        destination register (FPR for FPR-destination operations;
                                 carried to ``fpr_waddr_o``)
``a``       ``word_t``           ``f[rs1]``, or ``x[rs1]`` for FCVT.S.W, FCVT.S.WU, FMV.W.X
``b``       ``word_t``           ``f[rs2]`` (unused operands are don't care)
``c``       ``word_t``           ``f[rs3]`` (FMADD family)
==========  ===================  ==========================================================

Operation encoding ``od_fpu_op_e`` (5 bits) and destination kind (``fpu_dst_gpr(op)``):

======  ==================  ================  ======  ==================  ================
value   name                destination       value   name                destination
======  ==================  ================  ======  ==================  ================
0x00    ``FOP_ADD``         FPR               0x0C    ``FOP_MIN``         FPR
0x01    ``FOP_SUB``         FPR               0x0D    ``FOP_MAX``         FPR
0x02    ``FOP_MUL``         FPR               0x0E    ``FOP_EQ``          GPR
0x03    ``FOP_MADD``        FPR               0x0F    ``FOP_LT``          GPR
0x04    ``FOP_MSUB``        FPR               0x10    ``FOP_LE``          GPR
0x05    ``FOP_NMSUB``       FPR               0x11    ``FOP_CLASS``       GPR
0x06    ``FOP_NMADD``       FPR               0x12    ``FOP_CVT_W_S``     GPR
0x07    ``FOP_DIV``         FPR               0x13    ``FOP_CVT_WU_S``    GPR
0x08    ``FOP_SQRT``        FPR               0x14    ``FOP_CVT_S_W``     FPR
0x09    ``FOP_SGNJ``        FPR               0x15    ``FOP_CVT_S_WU``    FPR
0x0A    ``FOP_SGNJN``       FPR               0x16    ``FOP_MV_X_W``      GPR
0x0B    ``FOP_SGNJX``       FPR               0x17    ``FOP_MV_W_X``      FPR
0x18    ``FOP_BFDOT``       FPR               0x1A    ``FOP_BFCVT_SBL``   FPR
0x19    ``FOP_BFCVT_BS``    GPR               0x1B    ``FOP_BFCVT_SBH``   FPR
======  ==================  ================  ======  ==================  ================

Values 0x1C to 0x1F are never presented (asserted). Helpers in ``od_fpu_pkg`` for decode and
``od_core``:

* ``fpu_req_from_instr(valid, instr, frm, rs1, rs2, rs3)``: the whole request from the 32-bit
  instruction (OP-FP, MADD, MSUB, NMSUB, NMADD, and the custom-0 BF16 operations), the committed
  ``frm`` and the forwarded operand values; legality is decode's;
* ``fpu_op_from_instr(instr)``; ``fpu_dst_gpr(op)`` (GPR destination); ``fpu_src_gpr(op)``
  (operand ``a`` is a GPR: FCVT.S.W, FCVT.S.WU, FMV.W.X, BFDOT, BFCVT.S.BF16);
  ``fpu_src_gpr_b(op)`` (operand ``b`` is a GPR: BFDOT); ``fpu_is_bf16(op)`` (rounds by
  ``frm``); ``fpu_reads_b(op)``, ``fpu_reads_c(op)``
  (FPR operands read); ``fpu_is_ds(op)`` (FDIV, FSQRT); ``fpu_uses_rm(op)`` (the instruction's rm
  field is a rounding mode, so DYN with a reserved ``frm`` is illegal); ``fpu_latency(op)``.

Pipeline behaviour
------------------

Stage occupancy. The unit holds at most one instruction per stage (E2, W, FW) plus the divide or
square root in E1. The valid bits are reset to 0. At each rising clock edge:

* ``E2.valid <= e1_adv_i ? (req_i.valid & ~kill_e1_i & ~kill_e2_i) : (e2_adv_i | kill_e2_i) ? 0 :
  E2.valid``; on ``e1_adv_i`` with ``req_i.valid`` the E2 records capture the E1 computation;
* ``W.valid <= w_adv_i ? (e2_adv_i & E2.valid & ~kill_e2_i) : W.valid``; on ``e2_adv_i`` the W
  records capture the E2 results;
* ``FW.valid <= w_adv_i & W.valid & commit_i & (W has an FPR destination) & ~(W predicated
  off)``; FW is valid for
  exactly one cycle; ``fpr_we_o`` is ``FW.valid``;
* ``fflags`` accumulates as described above.

Controls the unit relies on (``od_core`` guarantees them; assertions check them):

* lockstep: ``e1_adv_i`` with a valid E2 implies ``e2_adv_i`` or ``kill_e2_i``; ``e2_adv_i`` with a
  valid W implies ``w_adv_i``; ``commit_i`` implies ``w_adv_i``;
* ``kill_e2_i`` implies ``kill_e1_i``;
* ``e1_adv_i`` never while ``e1_hold_o`` is 1;
* a W instruction that leaves without committing comes with ``kill_e2_i`` (nothing younger
  survives it; FP instructions themselves never trap);
* CSR writes of 0x001 to 0x003 only while E2, W and FW are empty and no divide or square root
  runs (CSR instructions are serializing).

Divide and square root protocol (the integer divider's protocol, with the start implied by the
request):

* start: ``req_i.valid`` with ``op`` FDIV or FSQRT is a level, sampled while the unit is idle;
  the cycle it is sampled without ``kill_e1_i`` is cycle 1;
* ``e1_hold_o`` is 1 from cycle 1 to cycle 29; ``ds_done_o`` is 1 from cycle 30 and stays until
  the instruction leaves E1 (``e1_adv_i``) or is killed; the result waits in the unit while E1 is
  held by another cause;
* cancel: ``kill_e1_i`` in any cycle (cycle 1 to the done cycle included) returns the unit to idle
  at the end of that cycle and has priority over the start; a start in the next cycle is
  accepted. An interrupt flushes E1, which cancels the operation; after the handler the
  instruction is fetched again and restarts from cycle 1 (replay). Nothing of a cancelled
  operation reaches E2 or the flags;
* a new start is accepted in the cycle after the previous one left E1.

Cycle table of back-to-back dependent FMADDs (``M1`` writes ``f1``, ``M2`` reads ``f1``):

=====  =====  =====  =====  =====  ==================================================
cycle  E1     E2     W      FW     note
=====  =====  =====  =====  =====  ==================================================
1      M1
2             M1                   ``M2`` waits in D (scoreboard)
3                    M1
4                           M1     FPR ``f1`` written at the end of the cycle
5      M2                          operand from ``fpr_fwd_data_o`` (registered FW value)
=====  =====  =====  =====  =====  ==================================================

Timing
------

With the BF16 operations (``make synth-unit UNIT=od_fpu CFG=sensor``: ORFS, ASAP7 slow corner,
ideal clocks and wires, registered ports, ``syn/od_unit.sdc``; the unit does not depend on the
configuration): 20,585 cells, worst setup slack +1,127.0 ps against 2.5 ns, on the BFDOT E2 path
(E2 record, shifters, 3:2 compressor, compound adder, magnitude, zero detect, W record). Worst
slack per group of that run: BFDOT E2 +1,127.0 ps; BFDOT W window into the rounder's FW record
(selection, leading-zero count, limited shift) +1,148.1 ps; BFDOT E1 (request, products,
distances, order and mode, shift selection, E2 record) +1,252.2 ps; FMA E1 +1,297.4 ps; FMA E2
+1,307.5 ps; divide/square-root recurrence +1,387.3 ps; FW rounding into the forwarding register
+1,403.6 ps. The E1 figures do not include the core's forwarding multiplexer in front of
``req_i`` (about 0.2 ns); the unit with it and with the layout's port budget follows. The table
below is the run before the BF16 operations.

``od_core_fp`` alone with every port under the layout's budget (``make synth-unit
UNIT=od_core_fp CFG=sensor OD_UNIT_IO_PCT=30``: a 750 ps input or output delay on every port,
otherwise as above): 20,271 cells; worst setup slack +376.7 ps, input to register, from
``w_ld_data_i`` (an FLW result forwarded into operand ``c`` of a BFDOT) through the unpack, the
distances, the order and mode and the shift selection into the BFDOT E2 record. Worst slack per
input port: ``w_ld_data_i`` +376.7 ps, ``e1_gpr_b_i`` +400.2 ps, ``e1_gpr_a_i`` +461.4 ps (all
three into the BFDOT E2 record; into the FMA's E2 record +390.8, +414.4 and +475.5 ps),
``csr_rd_req_i`` +712.5 ps (to ``csr_rd_rsp_o``), ``e1_instr_i`` +846.2 ps, ``e1_fpu_i``
+876.1 ps (to ``e1_hold_o``), the stalls, kills, commit, flush, ``e1_pred_off_i``, ``csr_wr_i``,
``d_fp_i`` and ``d_fpu_op_i`` +1,368.1 ps or more. Register to register +969.8 ps, register to
output +505.3 ps (the FCVT.W(U).S rounding into ``e2_result_o``).

Before the BF16 operations (``make -f syn/syn.mk synth-unit UNIT=od_fpu``: ORFS, ASAP7 slow
corner, ideal clocks and wires, ``od_fpu`` as the top with registered ports,
``syn/od_unit.sdc``), npu-control (the unit does not depend on the configuration): 11,211
cells, worst setup slack 767 ps against 2.5 ns. Worst slack per stage:

===============================================================  ============
path                                                             slack
===============================================================  ============
E1: request, classify, product tree / addend shift, E2 record    1,226 ps
E2: compressor, compound adder, magnitude, W window              1,118 ps
W: leading-zero count, limited shift, FW record                  1,163 ps
FW: rounding, result into the forwarding register                1,417 ps
FDIV/FSQRT recurrence step (remainder to remainder)              1,391 ps
FDIV/FSQRT set-up (cycle 2: normalize, exponent, limit)          1,414 ps
E2: FCVT.W(U).S rounding to ``e2_result_o``                      1,376 ps
request valid into the clock-gate enables                        767 ps
===============================================================  ============

The E1 figure does not include the core's forwarding multiplexer in front of ``req_i`` (about
0.2 ns on the core page). Placement and wires will take part of these margins.

In the pipeline (``make synth CFG=sensor``, the whole top level with the FPU connected; Timing
page, "With the FPU in the pipeline"): the first run met 2.5 ns, but its worst end point was an
FPU clock-gate latch: the slot-0 branch's mispredict kill, which is the FPU's ``kill_e1_i``,
reached the ``od_fdivsqrt`` datapath clock-gate enable through the divider's cancel and borrowed
782 ps of the latch's 1,231 ps; the stalls reached the E2 clock gates through ``e1_adv_i``
(114 ps borrowed). The clock-gate enables are now registered-state supersets of the load enables
(Clock gating, below), and the FPU operation reaches ``req_i`` registered from D. No datapath path
of the FPU (normalization, rounding, the multiply-add) was among the 20 worst paths of that run:
the worst data pin of the design, +258 ps, is the LSU's address-register index into a DTCM macro.
After that change (``make synth CFG=sensor``, the as-built RTL): timing met, 168,680 cells,
worst end point the MAC accumulator clock gate (outside the FPU, 11 ps borrowed), worst data pin
+259 ps (the LSU path above); no FPU or FP-side path is among the 20 worst distinct paths, whose
last has +349 ps. npu-control has not been synthesized with the FPU; the unit does not depend on
the configuration.

Clock gating
------------

Every group of datapath registers sits behind its own ``od_clk_gate``. The gate's enable is a
function of registers only, a superset of the group's load enable, and the registers keep their
exact load enables inside the gated domain, so gating never changes function or timing; no stall,
kill or commit decision of the cycle reaches a clock-gate latch (in the pipeline those arrive late:
a mispredict kill comes after the branch unit's adder and compare). In ``od_fpu`` the E2, W and FW
records are clocked while E1 holds an FP instruction (``req_i.valid``, except while an FDIV or
FSQRT iterates: until ``ds_done_o``), while E2 holds one, while
W holds one, and load with ``e1_adv_i & req_i.valid``, ``e2_adv_i & E2.valid``,
``w_adv_i & W.valid``; the forwarding copy is clocked and loaded with FW valid. ``od_fma``'s E2
and W records and ``od_fpu_cvt``'s E2 record use the same clock enables and loads as ``od_fpu``'s.
``od_fpu_round``'s FW record is clocked while W holds an instruction whose FPR result is rounded
(not a bypass or special result, whose window is not defined, nor a GPR result) and loads when it
moves to FW. ``od_fdivsqrt``'s datapath is clocked for a start while idle (the cancel is left out
of the clock enable; ``accept``, with the cancel, stays the load enable) and in the set-up and
iteration cycles. A stall therefore pulses the clock of a stage that holds an FP instruction
without loading it; an idle FPU, or one whose divide or square root iterates, has every datapath
clock but the divider's stopped. Valid bits, the divider control state and the CSRs are on the
free-running clock. ``test_en_i`` keeps the gates open.

Assertions
----------

At the end of the modules (``ifndef SYNTHESIS``): the lockstep and kill rules above, no
``e1_adv_i`` while ``e1_hold_o``, legal operation and resolved rounding mode with every valid
request, the divide and square root fixed latency (``ds_done_o`` exactly in cycle 30 without a
cancel, never earlier), a cancel always leaving the unit idle, the unit state legal, FW valid for
one cycle only and only after a commit, no CSR write while an FP instruction is in flight, and
one-hot class decode of each operand.

Integration
-----------

The FPU is connected to the pipeline (the Pipeline core page, sections on the FP side). The
pieces and the rules they follow:

* ``od_core_fp`` (``rtl/core``) holds the D/E1 register of the FPR operands and of the FPU
  operation, their E1 forwarding multiplexers, the request and the ``od_fpu`` instance.
  ``req_i`` is the request ``fpu_req_from_instr(e1_valid[1] && unit == UNIT_FPU, raw, frm_o, a,
  b, c)`` would build, with the operation taken from ``od_core_fp``'s own D/E1 register
  (``od_dec_t.fpu_op`` of slot 1's D record, decoded in D and loaded with the operands whenever
  E1 is not held, asserted equal to ``fpu_op_from_instr(raw)`` in E1) instead of being decoded
  from the bits in E1, so that every operation decode of ``od_fpu`` starts at a flop of the unit;
  ``a`` is the forwarded FPR ``rs1`` or, for ``fpu_src_gpr`` (FCVT.S.W(U), FMV.W.X, BFDOT,
  BFCVT.S.BF16), the forwarded GPR ``rs1`` of slot 1, ``b`` the forwarded FPR ``rs2`` or, for
  BFDOT, the forwarded GPR ``rs2``, and ``c`` the forwarded FPR ``rs3`` (``rd`` for BFDOT);
* ``e1_adv_i`` = ``!stall_e1``, ``e2_adv_i`` = ``!stall_e2``, ``w_adv_i`` = ``!stall_w``;
  ``kill_e1_i`` = the slot-1 E1 kill of ``od_core_ex`` (``e1_kill[1]``: the flush, or the
  mispredict of an older slot-0 branch), the same signal that cancels the integer divider, so
  any later cause of an E1 kill (the interrupt kill of E1) cancels an FDIV/FSQRT with no further
  wiring; ``kill_e2_i`` = ``flush``; ``commit_i`` = the slot-1 commit of W;
* ``stall_e1`` includes ``e1_hold_o``; FDIV and FSQRT are ``no_pair`` like DIV;
* GPR results: ``e2_result_o`` joins the slot-1 W result register in ``od_core_wb`` when the E2
  instruction is ``UNIT_FPU`` and ``e2_gpr_o``; these operations are ``late`` GPR writers
  (latency 2, forwarded from W like MUL);
* FPR file ``od_fpr_file`` (``rtl/decode``, in ``od_core_id``): 32 x 32 bits, not reset. Four
  read ports in D: ports 0, 1, 2 read ``rs1``, ``rs2``, ``rs3`` (``rd`` for BFDOT) of the FPU
  operation of the bundle (it can only go to slot 1), port 3 the store data ``rs2`` of the FSW
  (slot 0 only), so an FMA in slot 1 and an FSW in slot 0 read in one cycle. Write port 0 is
  the FLW at W commit, with write-through into the D read; write port 1 is
  ``fpr_we_o``/``fpr_waddr_o``/``fpr_wdata_o`` (FW, late data, no write-through); port 0 wins
  when both write one register;
* FPR scoreboard ``od_fp_scoreboard`` (``rtl/decode``, in ``od_core_id``): FLW is a late writer
  (load-in-use: a reader waits while the FLW is in E1; from E2 the reader takes the slot-0 W
  result register, from W the write-through); an FPU instruction with an FPR destination blocks
  its readers while it is in E1, E2 or W (define-in-use), and in FW the reader takes
  ``fpr_fwd_data_o`` in E1 (the FW writer is identified from ``fpr_we_o``/``fpr_waddr_o``, both
  registers). Every select is one-hot and registered with the instruction; the interlock uses
  registered state only. Two instructions of one bundle that write one FPR, or where the younger
  reads an FPR the older writes, do not pair;
* structural conflicts: every FPR result of the unit has the same latency and a single FPU
  instruction enters E1 per cycle, so FPU results reach FW in issue order, one per cycle; the FLW
  writes through its own port. No two writers ever compete for a write port, so no issue rule is
  needed beyond the FPR dependencies, and every timing is fixed at issue;
* CSR bus: the unit is ``unit_rsp_i[5]`` of ``od_csr`` (``NumRsp`` = 7); ``od_csr`` reports F in
  ``misa`` and implements ``mstatus.FS``/``SD`` as stated under Architectural state. FS becomes
  Dirty at the commit of any FPU instruction or FLW (``od_core_wb``'s ``fs_dirty_o``) and at a
  CSR write of 0x001 to 0x003;
* fflags readers: only CSR instructions read ``fflags`` (serializing: they issue when E1, E2 and W
  are empty and read in E1 one cycle later, after the last FW accumulation), so the flags need no
  interlock of their own;
* retire record: the FPR value of an FP instruction is known in FW, one cycle after it leaves W;
  ``od_core_wb`` registers the retire bundle once more and fills ``fpr_wdata`` and
  ``fflags_wdata`` in that cycle (Interfaces page, Retire interface).

BF16 operations in the pipeline: decoded by ``od_decode_ext`` (custom-0, ``f3 = 101``,
``f2 != 00``; illegal without ``Cfg.bf16_en``, while ``mstatus.FS`` is Off and while ``frm``
holds 5, 6 or 7); FP class, slot 1, pairing as the other FP instructions. BFDOT reads GPRs
``rs1`` and ``rs2`` (ports A and B of slot 1, with the integer forwarding and interlocks) and FPR
``rd`` as operand ``c`` (``fc = rd``, the FP scoreboard's third source) and writes FPR ``rd``;
BFCVT.S.BF16 reads GPR ``rs1`` and writes FPR ``rd``; BFCVT.BF16.S reads FPRs ``rs1`` and
``rs2`` and writes GPR ``rd`` as a ``late`` writer. BFDOT and BFCVT.S.BF16 allow static
predicates only; the predicate register of BFCVT.BF16.S is ``rd``. The slot-1 predicate outcome
reaches ``pred_off_i``; ``od_core_wb`` sets FS Dirty only for a committed FPU instruction that is
not predicated off, and the retire record's ``fflags_we`` is clear for a predicated-off one.

Decode (``od_decode``, class enable ``DEC_EN_FP`` set): every F instruction fills the FPR sources
(``fa``/``fb``/``fc`` with enables; ``rs1`` from the GPR file for FCVT.S.W(U) and FMV.W.X), the
destination (FPR ``frd``, or GPR ``rd`` with ``late`` for ``fpu_dst_gpr``), ``no_pair`` for FDIV
and FSQRT, FLW's FPR destination and FSW's FPR store-data source. It is an illegal instruction
while ``mstatus.FS`` is Off, and when ``rm = 111`` where ``fpu_uses_rm`` while ``frm_o`` is 5, 6
or 7.

FP state on interrupts and traps
--------------------------------

The FPRs, ``fcsr`` and ``mstatus.FS`` are not shadowed or saved by hardware: trap and interrupt
entry leave them unchanged, and a handler that uses FP registers saves and restores the ones it
uses. FSW and FLW are slot-0 instructions and never pair with each other, so a handler pays one
cycle per saved and one per restored register: saving and restoring all 32 FPRs costs 32 FSW + 32
FLW = 64 issue cycles (a slot-1 instruction, for example the integer work of the handler, can
pair with each of them), plus ``fcsr`` (two serializing CSR accesses) when the handler's FP code
may change the flags or the rounding mode. Store-buffer full stalls add to the saves when the
drain loses its bank (TCM page). ``mstatus.FS`` lets software skip the save: the state is Dirty
only after an FP write since the last time software set it to Clean. An FDIV or FSQRT in E1 when
an older instruction traps is cancelled through the slot-1 E1 kill and executes again from its
first cycle after the handler returns (the replay costs up to ``FPU_DS_CYCLES`` = 30 cycles); the
interrupt path is not yet connected to ``od_core``, and its kill of E1 cancels the same way once it
drives that kill. An FP instruction that has committed at W always completes in FW.
