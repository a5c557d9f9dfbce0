Instruction set
===============

Omaha-DSP implements RV32IMFC with Zicsr and Zifencei, machine and user modes, and the Omaha-DSP
extension described here. The extension lives in the four custom major opcodes. The constants of
this page are in ``rtl/pkg/od_isa_pkg.sv``; where the two disagree, this page is normative and the
package is wrong.

The addressing modes, saturation, rounding and fractional arithmetic follow the treatment of the
thesis "Scalable DSP Core Architecture Addressing Compiler Requirements" (chapters on the data
path, the address generation unit and the branch file). Its encodings are not used. Following its
argument against mode registers, saturation, rounding and integer/fractional selection are fields
of each instruction; there is no global arithmetic mode.

Base ISA notes
--------------

* ``misa`` reports I, M, F, C, U and X.
* F (single precision, no D, so no NaN boxing): every instruction of the RISC-V unprivileged
  specification's F chapter, executed by the FPU (Floating-point unit page for the arithmetic,
  the flags and the latencies). ``mstatus.FS`` follows the privileged specification (Registers
  page): while it is Off every F instruction (FLW and FSW and their compressed forms included)
  and every access of ``fflags``, ``frm`` and ``fcsr`` raises illegal instruction; an instruction
  with the dynamic rounding mode (``rm = 111``) while ``frm`` holds 5, 6 or 7 raises illegal
  instruction; ``rm`` values 5 and 6 are always illegal. FLW and FSW are word accesses of the
  load-store unit with the faults of LW and SW (misaligned, access fault, AXI bus error).
* Misaligned loads and stores raise the address-misaligned exception, with one exception: a
  32-bit load at a halfword-aligned address in the X or Y DTCM is performed (see *32-bit loads
  in the DTCMs* below). Stores and sub-word loads must be naturally aligned.
* ``FENCE`` drains the store buffer; ``FENCE.I`` drains it and refetches the next instruction.
* ``WFI`` stalls at W until an interrupt is pending (globally enabled or not).
* ``ECALL``, ``EBREAK`` and ``MRET`` are supported; ``MRET`` in user mode is illegal.
* ``rd = x0`` discards a result. Writing x0 never changes the dynamic flags of x0.

Extension field layout
----------------------

Unless a format below says otherwise, every extension instruction is laid out as::

   31    27 26  25 24   20 19   15 14  12 11    7 6      0
  +--------+------+-------+-------+------+-------+--------+
  |  pred  |  f2  |  rs2  |  rs1  |  f3  |  rd   | opcode |
  +--------+------+-------+-------+------+-------+--------+

Fields marked "0" in a format must be zero; any encoding not listed on this page, any reserved
field value, and any nonzero "0" field raises illegal instruction (mcause 2, mtval = the
instruction bits). ``sext(x)`` sign-extends, ``zext(x)`` zero-extends.

Predicates
----------

Every extension instruction has the predicate field ``pred[4:0]`` in bits [31:27].

===========  ==================================================================================
pred         condition
===========  ==================================================================================
``00000``    always (unpredicated)
``1 n sss``  static flag ``f[sss]``, inverted when ``n`` = 1
``0 n 001``  Z: the predicate register is zero
``0 n 010``  S: the predicate register is negative (sign bit set)
``0 n 011``  V: the last write of the predicate register saturated
``0 n 100``  P: the predicate register is positive (not zero and not negative)
``0 1 000``  reserved
``0 n 101``  reserved (also ``110``, ``111``)
===========  ==================================================================================

``n`` inverts the condition. Dynamic conditions (``pred[4]`` = 0) test the *predicate register*:
the GPR destination ``rd`` of the instruction, the accumulator destination of MAC and
accumulator-write instructions, ``rd_x`` of the dual load, and ``rt`` of ``BRF``. An instruction
that has no such register (stores, compares, flag logic, loop setup, address-register control) may
only use ``always`` or a static flag; a dynamic predicate there is illegal. This is the
destination-register-related flag selection of the thesis's branch-file chapter (its FSEL
publication).

A dynamically predicated instruction therefore reads the flags of its own destination: the
scoreboard treats the destination as a source.

A predicated-off instruction writes nothing (no register, flag, accumulator, pointer, loop
register or CSR), performs no memory access, raises no exception other than illegal instruction
(decode precedes predication), and retires marked predicated-off. ``BRF`` is the exception: its
predicate is its branch condition and it is never reported predicated-off.

Dynamic flags
-------------

Every GPR and every accumulator carries three dynamic flags, latched with every write:

* ``Z``: the written value is zero (32 bits for a GPR, 40 bits for an accumulator);
* ``S``: the sign bit of the written value (bit 31, or bit 39);
* ``V``: the instruction saturated the written value (in any lane, or in the fractional
  ``-1 x -1`` product). Every instruction that cannot saturate writes V = 0.

Z and S are functions of the register value, except after an interrupt return, which restores
the flags saved at the entry; V is architectural state of its own, visible in
``odgprsat`` and ``odflags`` (see registers). Loads write V = 0.

Static flags
------------

Eight static flags ``f0``..``f7`` form the branch file together with the dynamic flags. They are
written by compares and flag logic and read through ``odflags``.

SIMD ALU operations (custom-0, opcode ``0001011``)
--------------------------------------------------

Class ALU: either slot, result at the end of E1. All write ``rd``; the predicate register is ``rd``.
Lanes: ``.H`` lanes are 16-bit halves ``x[15:0]`` (lane 0) and ``x[31:16]`` (lane 1); ``.B`` lanes
are bytes. Saturating operations saturate to the signed lane range and set V if any lane saturated.

=====  ====  =========  ===============================================================================
f3     f2    mnemonic   semantics
=====  ====  =========  ===============================================================================
000    00    ADD16      per halfword ``a + b`` modulo 2^16
000    01    SUB16      per halfword ``a - b``
000    10    ADDS16     per halfword signed saturating ``a + b``
000    11    SUBS16     per halfword signed saturating ``a - b``
001    00    ADD8       per byte ``a + b``
001    01    SUB8       per byte ``a - b``
001    10    ADDS8      per byte signed saturating
001    11    SUBS8      per byte signed saturating
010    00    MIN16      per halfword signed minimum
010    01    MAX16      per halfword signed maximum
010    10    MIN8       per byte signed minimum
010    11    MAX8       per byte signed maximum
011    00    PKLL16     ``rd = {rs2[15:0], rs1[15:0]}``
011    01    PKHH16     ``rd = {rs2[31:16], rs1[31:16]}``
011    10    SRAR16     per halfword rounding arithmetic shift right by ``rs2[3:0]``
011    11    SRAR       32-bit rounding arithmetic shift right by ``rs2[4:0]``
100    00    BFEXT      signed bit-field extract (below)
100    01    BFEXTU     unsigned bit-field extract
100    10    BFINS      bit-field insert
=====  ====  =========  ===============================================================================

BF16 operations: ``f3 = 101``, ``f2`` = ``01``, ``10``, ``11`` (present when ``Cfg.bf16_en``,
else illegal; class FP, slot 1, executed by the FPU, not ALU operations). BF16 is the upper half
of an IEEE 754 single: sign, 8 exponent bits, 7 fraction bits; a packed BF16 word holds two,
``lo = x[15:0]`` and ``hi = x[31:16]``. All three are illegal while ``mstatus.FS`` is Off and, like
every F instruction with the dynamic rounding mode, while ``frm`` holds 5, 6 or 7; they round by
``frm``. They accrue ``fflags`` and set ``FS`` Dirty as FPU instructions do. Results and flags
follow the F extension: subnormal inputs and results are kept (no flushing), a NaN result is the
canonical NaN (``0x7FC00000``, BF16 ``0x7FC0``), a signaling NaN input raises NV, tininess is
detected after rounding.

=====  ==============  =======================================================================
f2     mnemonic        semantics
=====  ==============  =======================================================================
01     BFDOT           ``fd = fd + a.hi * b.hi + a.lo * b.lo`` with ``fd = [11:7]`` (an FPR,
                       read and written), ``a = x[rs1]``, ``b = x[rs2]`` (packed BF16). The two
                       products and the sum are exact; the single result is rounded once to
                       single precision. NV for ``inf * 0``, for a sum of infinities of opposite
                       signs, or any signaling NaN among the five inputs (the first two also when
                       another input is a quiet NaN, as for FMADD's ``0 * inf``); OF, UF, NX from
                       the one rounding. When the exact sum is zero: the common sign when the
                       three terms (both products and ``fd``) are zeros of one sign, else ``+0``,
                       or ``-0`` when rounding down (RDN), as IEEE 754 sums. FPR latency
                       (``FPU_LAT_FPR``), one per cycle. Static predicates only.
10     BFCVT.BF16.S    ``rd = {bf16(f[rs2]), bf16(f[rs1])}``: two singles rounded to BF16 by
                       ``frm`` (overflow gives infinity or the largest finite value by the
                       rounding mode, OF and NX; UF for a tiny inexact result). GPR latency
                       (``FPU_LAT_GPR``). The predicate register is ``rd``.
11     BFCVT.S.BF16    ``fd = f32(x[rs1].lo)`` when ``[24:20]`` = 0, ``f32(x[rs1].hi)`` when it is
                       1 (other values reserved); ``fd = [11:7]``. Exact (a BF16 value widened
                       with 16 zero bits), except that a NaN gives the canonical NaN and a
                       signaling NaN raises NV. FPR latency. Static predicates only.
=====  ==============  =======================================================================

Rounding shift right of a lane ``x`` by ``sh``: ``(x + (sh ? 2^(sh-1) : 0)) >>> sh`` computed one bit
wider than the lane, result truncated to the lane (it always fits). ``sh = 0`` returns ``x``.

Bit fields, with ``pos = rs2[12:8]`` and ``len = rs2[4:0]``:

* ``BFEXTU``: ``t = rs1 >> pos`` (logical); ``rd = t & (2^len - 1)``; ``len = 0`` gives 0.
* ``BFEXT``: as ``BFEXTU``, then sign-extended from bit ``len-1``; ``len = 0`` gives 0.
* ``BFINS``: ``l = min(len, 16)``; ``mask = ((2^l - 1) << pos)`` truncated to 32 bits;
  ``rd = (rs1 & ~mask) | ((zext(rs2[31:16]) << pos) & mask)``. The field value is the upper half of
  ``rs2``, in the manner of common DSP deposit instructions.

Unary operations: ``f3 = 101``, ``f2 = 00``, the ``rs2`` field selects the operation.

=====  =========  ========================================================================================
rs2    mnemonic   semantics
=====  =========  ========================================================================================
0      ABS16      per halfword ``|a|``, ``-32768`` saturates to ``32767`` (V)
1      ABS8       per byte ``|a|``, ``-128`` saturates to ``127`` (V)
2      ABS        32-bit ``|a|``, ``-2^31`` saturates to ``2^31-1`` (V)
3      CLS        number of leading bits equal to bit 31, not counting bit 31 (0 to 31)
4      CLS16      per halfword, the same count over 16 bits (0 to 15)
5      UNPKL8     ``rd = {sext16(rs1[15:8]), sext16(rs1[7:0])}``
6      UNPKH8     ``rd = {sext16(rs1[31:24]), sext16(rs1[23:16])}``
7      UNPKL8U    as UNPKL8 with zero extension
8      UNPKH8U    as UNPKH8 with zero extension
9      SWAP16     ``rd = {rs1[15:0], rs1[31:16]}``
=====  =========  ========================================================================================

Immediate shifts, ``f3 = 110``: ``imm = [24:20]``.

====  =========  ============================================================================
f2    mnemonic   semantics
====  =========  ============================================================================
00    SLLI16     per halfword logical shift left by ``imm[3:0]``; ``imm[4]`` must be 0
01    SRAI16     per halfword arithmetic shift right by ``imm[3:0]``; ``imm[4]`` must be 0
10    SRARI16    per halfword rounding arithmetic shift right; ``imm[4]`` must be 0
11    SRARI      32-bit rounding arithmetic shift right by ``imm``
====  =========  ============================================================================

Clip and quantize, ``f3 = 111``: ``n = [24:20]``.

====  =========  =================================================================================
f2    mnemonic   semantics
====  =========  =================================================================================
00    CLIPI      ``rd = clamp(rs1, -2^n, 2^n - 1)`` (signed); V when clamped
01    CLIPUI     ``rd = clamp(rs1, 0, 2^n - 1)`` (rs1 signed); V when clamped
10    QNT8       ``t = rounding shift right of rs1 by n`` (as above, 33 bits);
                 ``rd = sext32(sat8(t))``; V when saturated
11    QNT16      as QNT8 with saturation to 16 bits
====  =========  =================================================================================

Dual X/Y load (custom-1, opcode ``0101011``)
--------------------------------------------

::

   31    27 26 25 24   20 19 18 17  15 14  12 11    7 6      0
  +--------+-----+-------+-----+------+------+-------+--------+
  |  pred  |  0  | rd_y  |  0  | ar_y | ar_x | rd_x  | opcode |
  +--------+-----+-------+-----+------+------+-------+--------+

Slot 0, load class. One 32-bit load from X DTCM through ``ar_x`` and one from Y DTCM through
``ar_y``, both post-modified by their modifiers (``a <- upd(a, m)``, with modulo or bit-reversed
update as configured for each register). ``rd_x = mem32[a_x]``, ``rd_y = mem32[a_y]``. The
predicate register is ``rd_x``. ``ar_x = ar_y`` or ``rd_x = rd_y != x0`` is illegal.
Each half is a 32-bit load of the rules in *32-bit loads in the DTCMs*: its address may be
halfword aligned, and in modulo mode its upper halfword wraps inside the buffer. Exceptions, X
half first: a half that the 32-bit load rule makes misaligned raises load address misaligned;
``a_x`` outside X DTCM or ``a_y`` outside Y DTCM raises load access fault; mtval is the address
of the faulting half (``a_x`` or ``a_y``). A faulting dual load writes nothing. Sustained rate:
one per cycle (a half whose wrapped upper halfword shares a bank with its lower halfword costs
one cycle, below).

Address registers and update rules
----------------------------------

Eight address registers ``a0``..``a7`` (named ``ar`` in encodings, distinct from the ABI names of
the GPRs), each with a modifier ``m``, a modulo base ``b`` and a modulo length ``l`` (bytes), and a
bit-reverse enable in ``odarmode``. All are 32 bits. The update of pointer ``a`` by a signed step
``s`` is:

* bit-reverse enabled: ``upd(a, s) = a +r s``, reverse-carry addition over all 32 bits (carries
  propagate from bit 31 towards bit 0 and the carry out of bit 0 is dropped); ``b`` and ``l`` are
  ignored. With ``s = N/2 * size`` and a buffer aligned to ``N * size`` this walks the buffer in
  bit-reversed order (FFT order);
* else ``l = 0``: ``upd(a, s) = a + s`` (linear);
* else (modulo): ``n = a + s``; if ``s >= 0`` and ``n >= b + l`` then ``n - l``; if ``s < 0`` and
  ``n < b`` then ``n + l``; else ``n``. Comparisons are unsigned, sums modulo 2^32. The result is
  correct for any base alignment and any length when ``b <= a < b + l`` and ``|s| <= l``; that
  includes a step larger than the remaining distance to the end of the buffer. Outside those
  limits the single correction above is still what the hardware computes.

Address-register loads and stores (custom-2, opcode ``1011011``)
----------------------------------------------------------------

Slot 0. ``funct3`` gives the access: ``000`` LB, ``001`` LH, ``010`` LW, ``100`` LBU, ``101`` LHU,
``011`` SB, ``110`` SH, ``111`` SW. ``size`` is 1, 2 or 4 bytes. Loads::

   31    27 26   25   24   20 19  18 17  15 14  12 11    7 6      0
  +--------+-----+-----+-------+------+------+------+-------+--------+
  |  pred  |off5 |mode2|off4:0 |mode1:0| ar  |  f3  |  rd   | opcode |
  +--------+-----+-----+-------+------+------+------+-------+--------+

Stores put the data register in [24:20] and the offset low bits in [11:7]::

  | pred | off5 | mode2 | rs2 (data) | mode1:0 | ar | f3 | off4:0 | opcode |

``mode = {[25], [19:18]}``; ``off = sext({[26], off4:0})`` (6 bits, -32..31), scaled by ``size``.

====  ======  =====================================================================
mode  name    access address and pointer update
====  ======  =====================================================================
000   POSTM   access at ``a``; then ``a <- upd(a, m)``; offset field must be 0
001   POSTI   access at ``a``; then ``a <- upd(a, off * size)``
010   PREM    ``a <- upd(a, m)``; access at the new ``a``; offset field must be 0
011   PREI    ``a <- upd(a, off * size)``; access at the new ``a``
100   IDXR    access at ``a + x[idx]`` (byte offset, not scaled); no update. ``idx`` is the
              offset field (5 bits; [26] must be 0)
101   IDXI    access at ``a + off * size``; no update
11x   \-      reserved
====  ======  =====================================================================

Pre- and post-modify take no extra cycle. Loads sign- or zero-extend as RV loads. The word load
(``f3 = 010``) follows *32-bit loads in the DTCMs*: halfword-aligned in a DTCM, with the
modulo wrap of its upper halfword. The predicate
register of a load is ``rd``; stores allow only static predicates. A faulting access (misaligned,
access fault) updates no pointer. Any address of the memory map may be used (TCMs, core-local
region, AXI).

32-bit loads in the DTCMs
-------------------------

A *32-bit load* is LW, C.LW, C.LWSP, FLW, C.FLW, C.FLWSP, the address-register word load and
each half of the dual X/Y load. Its access address ``A`` is the one its instruction defines. Its
*upper-halfword address* ``A2`` is:

==========================================  ================================================
access                                      ``A2``
==========================================  ================================================
POSTM, POSTI, each half of the dual load    ``upd(a, 2)`` (the access is at ``a``)
PREM, PREI                                  ``upd(a, s + 2)`` (the access is at ``upd(a, s)``;
                                            ``s + 2`` modulo 2^32, its sign that of the sum)
RV forms, IDXR, IDXI                        ``A + 2``
register with bit-reverse enabled           ``A + 2`` (instead of the two lines above)
==========================================  ================================================

``upd`` is the update rule of *Address registers and update rules* with the register's ``b`` and
``l``. For ``l = 0`` it is ``a + t``, so ``A2 = A + 2`` for every linear register. In modulo mode,
inside the limits of the rule (``b <= a < b + l``, ``l >= 2``, and for PREM/PREI
``-l <= s <= l - 2``), ``A2`` is the modulo rule applied to ``A + 2``: ``A + 2 - l`` when
``A + 2 >= b + l``, else ``A + 2``, so the access wraps inside the buffer. With the buffer limits
halfword aligned, the wrap happens only at the last halfword of the buffer (``A = b + l - 2``,
``A2 = b``). Outside those limits the table is still what the hardware computes.

Data and exceptions (mtval is ``A`` in every case, also when the cause lies in the upper
halfword):

* ``A`` in the X or Y DTCM: ``rd = {mem16[A2], mem16[A]}`` (the halfword at ``A`` in bits 15:0,
  the halfword at ``A2`` in bits 31:16). Load address misaligned when ``A`` is odd, ``A2`` is
  odd, or ``A2`` is not in the same DTCM as ``A``. So a linear 32-bit load at a halfword-aligned
  address is performed when its four bytes lie inside one DTCM, and raises load address
  misaligned when it crosses the end of the DTCM. When the buffer end ``b + l`` is odd, a wrap
  gives an odd ``A2`` (misaligned); without a wrap the upper halfword is read at ``A + 2`` even if
  its second byte lies past the buffer: the rule works on halfword addresses.
* ``A`` anywhere else (data-side ITCM, AXI space, core-local region): ``rd = mem32[A]``; load
  address misaligned unless ``A`` is word aligned. ``A2`` is not used (no wrap).
* The halfwords are checked by the PMP like the words that hold them (4-byte grain), the word
  of ``A`` first; a denial is a load access fault with mtval ``A``.

Cycles: a 32-bit DTCM load takes the cycles of any DTCM load when its two halfwords lie in one
word or in the two banks of the DTCM (banks interleave on the word address, so this holds for
every load without a wrap). When a wrap places ``A2`` in another word of the same bank
(``A[2] = A2[2]`` and ``A >> 2 != A2 >> 2``), the load costs one more cycle. For a buffer with
halfword-aligned limits this is the load at ``b + l - 2`` when bit 2 of ``b + l - 2`` equals bit 2
of ``b`` and the two are in different words; for example a word-aligned buffer whose length is a
multiple of 8 bytes never costs the cycle, one of 12 bytes costs it once per pass.

Stores are unchanged: they must be naturally aligned and do not wrap. Sub-word loads are
unchanged.

Control, branch file, loops and MAC (custom-3, opcode ``1111011``)
-------------------------------------------------------------------

**Compare** (``f3 = 000``; ALU class, either slot; static predicates only). ``fd = [9:7]``,
``op4 = {[26:25], [11:10]}``. ``f[fd] = (rs1 OP rs2)``; the immediate forms compare with
``sext(rs2 field)``.

=======  ========  ==========================================
op4      mnemonic  condition
=======  ========  ==========================================
0000     CMPEQ     ``rs1 == rs2``
0001     CMPNE     ``rs1 != rs2``
0010     CMPLT     signed ``rs1 < rs2``
0011     CMPGE     signed ``rs1 >= rs2``
0100     CMPLTU    unsigned ``rs1 < rs2``
0101     CMPGEU    unsigned ``rs1 >= rs2``
1000     CMPEQI    ``rs1 == sext(imm5)``
1001     CMPNEI
1010     CMPLTI    signed
1011     CMPGEI    signed
1100     CMPLTUI   unsigned compare with ``sext(imm5)``
1101     CMPGEUI   unsigned compare with ``sext(imm5)``
=======  ========  ==========================================

**Flag logic** (``f3 = 001``; ALU class, either slot; static predicates only). ``fd = [9:7]``,
``fs1 = [17:15]``, ``fs2 = [22:20]``, ``op3 = {[25], [11:10]}``; [26], [19:18] and [24:23] are 0.
``000`` AND, ``001`` OR, ``010`` XOR, ``011`` ANDN (``fs1 & ~fs2``), ``100`` ORN (``fs1 | ~fs2``),
``101`` SET (1), ``110`` CLR (0), ``111`` MOV (``fs1``).

**Branch on predicate** ``BRF`` (``f3 = 010``; slot 0). ``rt = [11:7]``;
``offset = sext({[26:15], 0})`` (-4096..+4094). Taken to ``pc + offset`` when the predicate is true
(``always`` makes it an unconditional jump). Resolved in E1 like RV branches, predicted by the same
tables.

**Loop setup** ``LPSETUP`` (``f3 = 011``; slot 0; issues alone, not serializing; static
predicates only).
``lid = [7]``; count ``= x[rs1]``; ``end = pc + zext({[26:20], [11:8], 0})``; ``start = pc + 4``.
``LPSETUPI`` (``f3 = 100``): count ``= zext([24:15])``; ``end = pc + zext({[26:25], [11:8], 0})``.
``[7]`` selects loop 0 or loop 1. ``end`` is the address just past the last instruction of the
body; ``end <= start`` is illegal. Count zero skips the body: the next instruction is at ``end``.

Loop semantics. A loop ``i`` is active while ``count_i != 0``. When an instruction whose address
plus length equals ``end_i`` of an active loop commits, and it is not a taken control transfer and
did not trap, then: if ``count_i > 1``, ``count_i`` decrements and the next instruction is
``start_i`` (the back edge); if ``count_i = 1``, ``count_i`` becomes 0 and execution falls through.
Loop 0 is checked before loop 1; when both end at the same address and loop 0 falls through,
loop 1 is checked in the same commit. A predicated-off last instruction counts as committed. A
taken branch or jump that is the last instruction of a body leaves the counts unchanged. The back
edge costs no cycle: fetch detects the end address and follows the back edge; the count
decrements at commit.

**Address-register control** (``f3 = 101``; slot 0; static predicates only), by ``f2``:

* ``00`` ARWR: ``[9:7] ar``, ``[11:10] sel`` (00 a, 01 m, 10 b, 11 l); ``reg = x[rs1]``; [24:20] 0.
* ``01`` ARRD: ``rd = reg``, ``[17:15] ar``, ``[19:18] sel``; [24:20] 0. Predicate register is rd.
* ``10`` ARADDI: ``[9:7] ar``, ``a <- upd(a, sext([24:15]))``; [11:10] 0.
* ``11`` LBCTL (serializing): ``[21:20]``: 00 lock mode off, 01 lock mode on, 10 unlock all lines,
  11 invalidate all lines; every other field 0 but the predicate: a static predicate, as for the
  group; a dynamic predicate is illegal. Lines allocated while lock mode is on are locked.

**MAC** (``f3 = 110``; slot 1). ``acc = [8:7]``, ``op4 = {[25], [11:9]}``, ``frac = [26]``. The
predicate register is ``acc``. Lanes of ``rs1`` and ``rs2`` are 16-bit halves (``lo``, ``hi``) or
bytes. ``P(x, y)`` is the product of two signed 16-bit values: ``sext(x) * sext(y)`` in integer
mode; in fractional mode (Q15 x Q15 -> Q31) ``(x * y) << 1``, where ``-32768 x -32768`` gives
``2^31 - 1`` and sets V.

=====  ========  ==============================================================================
op4    mnemonic  operation
=====  ========  ==============================================================================
0000   MACD      ``acc[a] += P(lo1, lo2)``; ``acc[a+1] += P(hi1, hi2)``; ``a`` even
0001   MSUD      ``acc[a] -= P(lo1, lo2)``; ``acc[a+1] -= P(hi1, hi2)``; ``a`` even
0010   MULD      ``acc[a] = P(lo1, lo2)``; ``acc[a+1] = P(hi1, hi2)``; ``a`` even
0011   MACS      ``acc[a] += P(lo1, lo2) + P(hi1, hi2)``
0100   MSUS      ``acc[a] -= P(lo1, lo2) + P(hi1, hi2)``
0101   MULS      ``acc[a] = P(lo1, lo2) + P(hi1, hi2)``
0110   MACXS     ``acc[a] += P(lo1, hi2) + P(hi1, lo2)``
0111   MACL      ``acc[a] += P(lo1, lo2)``
1000   DOTSS     ``acc[a] += sum over 4 bytes of s8 * s8``; frac must be 0
1001   DOTUU     ``acc[a] += sum of u8 * u8``; frac must be 0
1010   DOTSU     ``acc[a] += sum of s8(rs1) * u8(rs2)``; frac must be 0
=====  ========  ==============================================================================

Accumulators are 40-bit two's-complement (8 guard bits over Q31). Each accumulate is computed
exactly and saturated to the 40-bit range; saturation sets V. An odd ``a`` for a dual operation is
illegal. The predicate of a dual operation tests ``acc[a]``.

**Complex MAC** (``f3 = 110``, ``op4`` = ``1011``, ``1100``, ``1101``; slot 1; present when
``Cfg.cmac_en``, else illegal). The operands are packed Q15 (or 16-bit integer) complex values,
real part in the low halfword: ``x = lo1 + j*hi1`` from ``rs1``, ``y = lo2 + j*hi2`` from ``rs2``.
The destination is the accumulator pair ``re = acc[2p]``, ``im = acc[2p+1]`` with ``p = [8]``
(``a0``/``a1`` or ``a2``/``a3``); ``c = [7]`` selects the conjugate form ``x * conj(y)``.
``frac = [26]`` and ``P`` are those of the MAC table. The two parts of the product are:

* ``c = 0`` (``x * y``): ``R = P(lo1, lo2) - P(hi1, hi2)``, ``I = P(lo1, hi2) + P(hi1, lo2)``;
* ``c = 1`` (``x * conj(y)``): ``R = P(lo1, lo2) + P(hi1, hi2)``, ``I = P(hi1, lo2) - P(lo1, hi2)``.

=====  ===============  ========================================================================
op4    mnemonic         operation
=====  ===============  ========================================================================
1011   CMAC, CMACJ      ``re += R``; ``im += I`` (CMACJ: ``c = 1``)
1100   CMSU, CMSUJ      ``re -= R``; ``im -= I``
1101   CMUL, CMULJ      ``re = R``; ``im = I``
=====  ===============  ========================================================================

``R`` and ``I`` and each accumulate are computed exactly from the four products (each product
saturated first in the fractional ``-1 x -1`` case, which sets V of the accumulator it feeds) and
saturated to the 40-bit range; saturation sets V of that accumulator. Both accumulators are
written (the retire record's ``acc_we`` has both bits, ``acc_wdata[0]`` the real part). The
predicate register is ``re``. Class MAC with the latency of the dual MAC: back-to-back complex
MACs on one pair issue every cycle through the accumulator forwarding, and a complex MAC pairs
with a slot-0 instruction (a dual X/Y load included) in either order under the bundle rules of
every instruction (core page, *Issue and steering*): not with an older instruction that writes
one of its source registers. ``op4`` = ``1110`` and ``1111`` are reserved. A packed complex
result is extracted with ``EXTRP`` from ``s = 2p`` (below): real part to the low halfword, with
truncation or either rounding, and 16-bit saturation setting V.

**Accumulator operations** (``f3 = 111``; slot 1), by ``f2``. ``s = [16:15]`` source accumulator,
``d = [8:7]`` destination accumulator, ``sh = [24:20]``, ``rnd = [18:17]``, ``sat = [19]``.

* ``00`` EXTR: ``rd = ext32(acc[s])``
* ``01`` EXTRH: ``rd = sext32(ext16(acc[s]))``
* ``10`` EXTRP: ``s`` even; ``rd = {ext16(acc[s+1]), ext16(acc[s])}``
* ``11`` ACCMOV, operation in [24:20]: ``0`` ACCRL ``rd = acc[s][31:0]``; ``1`` ACCRH
  ``rd = sext32(acc[s][39:32])``; ``2`` ACCWL ``acc[d] = sext40(x[rs1])``; ``3`` ACCWH
  ``acc[d][39:32] = x[rs1][7:0]``, low bits kept; ``4`` ACCCLR ``acc[d] = 0``; ``5`` ACCMV
  ``acc[d] = acc[s]``. Reads (0, 1) need [19:17] = 0 and write rd; writes (2 to 5) need
  [11:9] = 0, write ``acc[d]`` (V = 0), and their predicate register is ``acc[d]``.

Extraction of a 40-bit value ``t`` with shift ``sh`` and rounding ``rnd``:

* ``00`` truncate: ``r = t >>> sh``;
* ``01`` two's-complement rounding (round half up): ``r = (t + 2^(sh-1)) >>> sh`` for ``sh > 0``;
* ``10`` convergent rounding (round half to even): ``q = t >>> sh``, ``f = t mod 2^sh``;
  ``r = q + 1`` if ``f > 2^(sh-1)``, or if ``f = 2^(sh-1)`` and ``q`` is odd; else ``r = q``;
* ``11`` reserved.

``r`` is computed exactly (41 bits). ``ext32`` is ``sat32(r)`` when ``sat = 1`` (V when
saturated), else ``r[31:0]``. ``ext16`` is ``sat16(r)`` when ``sat = 1``, else ``r[15:0]``. For
EXTRP, V is set when either half saturated. Extracting with ``sh = 16``, ``sat = 1`` turns a Q31
accumulator into a Q15 result.

Instruction classes and slots
-----------------------------

=========================  ======  ================================================================================
class                      slot    instructions
=========================  ======  ================================================================================
ALU                        0 or 1  RV OP/OP-IMM (not M), LUI, AUIPC, SIMD ALU, compare, flag logic
MUL                        1       MUL, MULH, MULHSU, MULHU
DIV                        1       DIV, DIVU, REM, REMU (iterative)
MAC                        1       MAC, complex MAC and accumulator operations
FP                         1       F extension: arithmetic, FMA, FDIV/FSQRT (iterative), compares,
                                   conversions, moves, FSGNJ*, FMIN/FMAX, FCLASS; BFDOT,
                                   BFCVT.BF16.S, BFCVT.S.BF16
load/store                 0       RV loads/stores, FLW/FSW, AR loads/stores, dual load
control                    0       branches, JAL, JALR, BRF
address-register control   0       ARWR, ARRD, ARADDI
serializing                0       issued alone: CSR*, ECALL, EBREAK, MRET, WFI, FENCE, FENCE.I, LBCTL
loop setup                 0       issued alone, not serializing: LPSETUP, LPSETUPI
=========================  ======  ================================================================================

Further rules
-------------

* Fields that an instruction does not use and that its format does not mark "0" are ignored
  (for example ``rt`` of a ``BRF`` with a static predicate, ``fs1``/``fs2`` of SET and CLR, ``fs2``
  of MOV). The reserved fields of FENCE and FENCE.I are ignored as the base ISA requires.
* A dynamic predicate on ``x0`` sees Z = 1, S = 0, V = 0.
* Dual load exception order: X misaligned, X outside X DTCM, X PMP denial, Y misaligned, Y
  outside Y DTCM, Y PMP denial (misaligned by the 32-bit load rule of each half).
* Dual MAC operations (MACD, MSUD, MULD) set the V flag of each accumulator from its own lane:
  its accumulate saturated or its fractional ``-1 x -1`` product saturated.
* The loop-end check uses the state after the instruction's own writes (a CSR write to a loop
  register by the last instruction of a body is seen). MRET and an ``LPSETUP``/``LPSETUPI`` with
  count zero are taken control transfers for this rule.
* LBCTL and every write of lp0start to lp1count or odlbctl refetch their successor after
  commit: the next instruction issues three cycles after it leaves W (two more than
  serialization alone).
* LPSETUP and LPSETUPI cost their issue slot when the body's last parcel (``end - 2``) is at
  least five fetch lines after the setup's line (``{pc[2:1], 0} + offset >= 42``), and three
  cycles more when it is closer or the count is zero; the hardware-loop page, section *Loop
  setup*, gives the rule and the costs. FENCE.I also invalidates the loop buffer.
* ``WFI`` is legal in user mode (mstatus.TW reads 0).
* Data loads and stores to the ITCM are allowed; instruction fetch from the DTCMs or the
  core-local region raises instruction access fault. A 32-bit instruction whose second half
  faults raises instruction access fault with ``mtval = pc + 2``.
* GPR, accumulator and FPR values are not reset; software initialises them.
* Pairing of F instructions: an FP instruction (slot 1) pairs with a slot-0 instruction in
  either order, FLW and FSW included, unless the younger reads or writes an FPR (or a GPR) that
  the older writes; FDIV and FSQRT issue without a partner. Two FP instructions, or two
  loads/stores, never pair.
