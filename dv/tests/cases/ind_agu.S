/* ind_agu: address-register addressing from doc/isa.rst (address registers and update rules,
   address-register loads and stores, dual load) and the load-store unit page (doc/lsu.rst),
   written from the specification only. The program carries its own implementation of the
   update rule upd(a, s) (upd_sw: linear, the single modulo correction with unsigned compares,
   and the reverse-carry sum rev(rev(a) + rev(s)) with a bit-by-bit reversal) and checks, after
   every access of every walk, the loaded value against an RV load of the address it computed
   and the pointer (ARRD) against its own pointer; stores are read back with RV loads. The
   scoreboard compares every committed instruction with the reference model as well.
   Walks, each on a buffer in X DTCM and one in Y DTCM (1 KB each, 1 KB aligned):
     linear   POSTM (m > 0, m < 0), POSTI, PREM, PREI with positive and negative steps
     modulo   every pre/post mode; bases at odd and even offsets, lengths that are not a multiple
              of the step, negative modifiers and immediates, |s| = l in both directions, a start
              in the middle of the buffer, a step larger than the distance to the end
     bit-rev  POSTM walks of N = 2 .. 256 elements (X) and 2 .. 64 (Y) for bytes, halfwords
              and words; a PREM walk; a bit-reversed POSTI byte store walk
     indexed  IDXR (positive and negative GPR offsets) and IDXI, no pointer update
     stores   POSTM, PREI, POSTI, PREM with modulo, linear and bit-reversed updates
     random   160 modulo buffers with random base, length (1 to 255), start and step (-l to l)
     AXI      modulo load and store walks on a buffer in AXI space (through the BIU)
     dual     dual loads with modulo X and bit-reversed Y, bit-reversed X and modulo Y with a
              negative modifier, both linear
   Failure codes: the number of the failing call. */
#include "od_test.h"

#define BUF_BYTES 1024
#define AXI_BUF   0x80008000

/* ---- a reference implementation of the update rule (doc/isa.rst) -------------------------- */
/* rev32 dst, src: bit reversal by swaps of bits, pairs, nibbles, bytes and halves; src
   destroyed, uses t4 and t5 */
.macro rev_swap src, mask, sh
  li t5, \mask
  srli t4, \src, \sh
  and t4, t4, t5
  and \src, \src, t5
  slli \src, \src, \sh
  or \src, \src, t4
.endm
.macro rev32 dst, src
  rev_swap \src, 0x55555555, 1
  rev_swap \src, 0x33333333, 2
  rev_swap \src, 0x0f0f0f0f, 4
  rev_swap \src, 0x00ff00ff, 8
  srli t4, \src, 16
  slli \src, \src, 16
  or \dst, \src, t4
.endm

/* swupd: s0 = upd(s0, step) with the step in sreg, base s1, length s2, bit-reverse flag s5 */
.macro swupd sreg
  mv a0, s0
  mv a1, \sreg
  mv a2, s1
  mv a3, s2
  mv a4, s5
  jal ra, upd_sw
  mv s0, a0
.endm

/* arset ar, mreg: a = s0, m = mreg, b = s1, l = s2 */
.macro arset ar, mreg
  arwr \ar, ARSEL_A, s0
  arwr \ar, ARSEL_M, \mreg
  arwr \ar, ARSEL_B, s1
  arwr \ar, ARSEL_L, s2
.endm

/* A load walk subroutine: s4 accesses through ar in mode with offset off; pre = 1 for the
   pre-modify modes; the step of the software model is s3 (the modifier for the M modes, which
   mreg = s3 writes into m; for the I modes the caller puts off * size in s3 and m gets the
   unrelated value of tp). Returns a0 = 0, or 1 (data) / 2 (pointer) at the first mismatch. */
.macro def_lwalk name, ar, ldop, rvop, mode, off, pre, mreg
  .balign 4
\name:
  mv s6, ra
  arset \ar, \mreg
77:
  \ldop a5, \ar, \mode, \off
  .if \pre
  swupd s3
  .endif
  \rvop a6, 0(s0)
  li a0, 1
  bne a5, a6, 78f
  .if \pre == 0
  swupd s3
  .endif
  arrd a7, \ar, ARSEL_A
  li a0, 2
  bne a7, s0, 78f
  addi s4, s4, -1
  bnez s4, 77b
  li a0, 0
78:
  mv ra, s6
  ret
.endm

/* A store walk subroutine: stores v = s4 + 0x40 with stop through ar, then reads the address
   the software model computed with rvop and compares; the same conventions as def_lwalk */
.macro def_swalk name, ar, stop, rvop, mode, off, pre, mreg
  .balign 4
\name:
  mv s6, ra
  arset \ar, \mreg
77:
  addi a5, s4, 0x40
  \stop a5, \ar, \mode, \off
  .if \pre
  swupd s3
  .endif
  \rvop a6, 0(s0)
  li a0, 1
  bne a5, a6, 78f
  .if \pre == 0
  swupd s3
  .endif
  arrd a7, \ar, ARSEL_A
  li a0, 2
  bne a7, s0, 78f
  addi s4, s4, -1
  bnez s4, 77b
  li a0, 0
78:
  mv ra, s6
  ret
.endm

/* A dual-load walk: X state s0..s3, s5 as above; Y state s7 (a), s8 (m), s9 (b), s10 (l),
   s11 (bit-reverse flag); s4 dual loads. Returns 0, 1 (X data), 2 (Y data), 3 (X pointer),
   4 (Y pointer). */
.macro def_dwalk name, arx, ary
  .balign 4
\name:
  mv s6, ra
  arset \arx, s3
  arwr \ary, ARSEL_A, s7
  arwr \ary, ARSEL_M, s8
  arwr \ary, ARSEL_B, s9
  arwr \ary, ARSEL_L, s10
77:
  dld a5, a6, \arx, \ary
  lw t0, 0(s0)
  li a0, 1
  bne a5, t0, 78f
  lw t0, 0(s7)
  li a0, 2
  bne a6, t0, 78f
  swupd s3
  mv a0, s7
  mv a1, s8
  mv a2, s9
  mv a3, s10
  mv a4, s11
  jal ra, upd_sw
  mv s7, a0
  arrd a7, \arx, ARSEL_A
  li a0, 3
  bne a7, s0, 78f
  arrd a7, \ary, ARSEL_A
  li a0, 4
  bne a7, s7, 78f
  addi s4, s4, -1
  bnez s4, 77b
  li a0, 0
78:
  mv ra, s6
  ret
.endm

/* walk call: a = base + aoff, m/step, b = base + boff, l, count, bit-reverse flag */
.macro walk fn, buf, aoff, step, boff, len, cnt, brev, code
  la s0, \buf + \aoff
  li s3, \step
  la s1, \buf + \boff
  li s2, \len
  li s4, \cnt
  li s5, \brev
  jal ra, \fn
  check_eq a0, 0, \code
.endm

/* bit-reversed POSTM walks over N = 2 .. nmax elements of size sz with fn on buf through the
   register whose odarmode bit is set by the caller; codes code + log2(N) */
.macro brwalks fn, buf, sz, nmax, code
  li s4, 2
1:
  la s0, \buf
  srli s3, s4, 1
  li t0, \sz
  mul s3, s3, t0
  li s1, 0
  li s2, 0
  li s5, 1
  mv a7, s4
  sw a7, 0(sp)
  jal ra, \fn
  lw s4, 0(sp)
  beqz a0, 2f
  li a0, \code
  j od_finish
2:
  slli s4, s4, 1
  li t0, \nmax
  bleu s4, t0, 1b
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  addi sp, sp, -16
  li tp, 0x00000ff0          /* an m value no I-mode walk may use */
  /* buffer contents: a linear congruential sequence, different in X and Y */
  li t0, 0x13579bdf
  li t1, 1103515245
  li t2, 12345
  la a0, xbuf
  la a1, ybuf
  li a2, BUF_BYTES / 4
1:
  mul t0, t0, t1
  add t0, t0, t2
  sw t0, 0(a0)
  xori t3, t0, 0x5a5
  sw t3, 0(a1)
  addi a0, a0, 4
  addi a1, a1, 4
  addi a2, a2, -1
  bnez a2, 1b

  /* ---- linear ---- */
  walk w_postm_lw,  xbuf, 16, 4, 0, 0, 20, 0, 1
  walk w_postm_lh,  ybuf, 200, -6, 0, 0, 20, 0, 2
  walk w_posti_lbu_p5, xbuf, 1, 5, 0, 0, 30, 0, 3
  walk w_posti_lw_m3, ybuf, 600, -12, 0, 0, 20, 0, 4
  walk w_prem_lhu,  xbuf, 100, -2, 0, 0, 30, 0, 5
  walk w_prem_lw,   ybuf, 0, 12, 0, 0, 20, 0, 6
  walk w_prei_lw_p31, xbuf, 0, 124, 0, 0, 7, 0, 7
  walk w_prei_lh_m32, ybuf, 1000, -64, 0, 0, 15, 0, 8
  walk w_postm_lbu, ybuf, 77, 1, 0, 0, 20, 0, 9
  walk w_postm_lhu, xbuf, 512, -2, 0, 0, 20, 0, 10

  /* ---- modulo ---- */
  walk w_postm_lbu, xbuf, 25, 7, 5, 23, 50, 0, 20
  walk w_postm_lbu, ybuf, 3, -5, 3, 17, 50, 0, 21
  walk w_prem_lhu,  xbuf, 16, -4, 6, 30, 40, 0, 22
  walk w_prem_lw,   ybuf, 44, 28, 36, 28, 5, 0, 23
  walk w_posti_lw_p3, xbuf, 48, 12, 12, 40, 30, 0, 24
  walk w_prei_lh_m3, ybuf, 22, -6, 20, 38, 40, 0, 25
  walk w_postm_lw,  xbuf, 68, -28, 64, 28, 5, 0, 26
  walk w_postm_lw,  ybuf, 16, -4, 8, 1000, 10, 0, 27
  walk w_posti_lbu_m7, xbuf, 309, -7, 301, 9, 30, 0, 28
  walk w_postm_lh,  ybuf, 130, 6, 102, 34, 40, 0, 29
  walk w_posti_lbu_p5, ybuf, 513, 5, 511, 13, 40, 0, 30
  walk w_prei_lw_p31, xbuf, 300, 124, 260, 200, 20, 0, 31
  walk w_prei_lh_m32, ybuf, 900, -64, 700, 250, 20, 0, 32
  walk w_posti_lw_m3, xbuf, 800, -12, 792, 44, 20, 0, 33
  walk w_postm_lhu, ybuf, 2, 10, 0, 10, 8, 0, 34

  /* ---- modulo, random: 160 buffers from a linear congruential sequence: base anywhere in
     the first 512 bytes, length 1 to 255, start anywhere in the buffer, step -l to +l; eight
     byte accesses each, POSTM and PREM alternately, X and Y buffers alternately ---- */
  li s8, 0x2545f491
  li s9, 160
3:
  li t0, 1664525
  mul s8, s8, t0
  li t0, 1013904223
  add s8, s8, t0
  srli t1, s8, 8
  andi s2, t1, 255
  bnez s2, 4f
  li s2, 1
4:
  srli t1, s8, 16
  andi t1, t1, 511
  andi t2, s9, 1
  la s1, xbuf
  beqz t2, 5f
  la s1, ybuf
5:
  add s1, s1, t1
  /* a = b + (r mod l), s = (r' mod (2l + 1)) - l, by remu on the program's own values */
  srli t1, s8, 3
  remu t1, t1, s2
  add s0, s1, t1
  slli t2, s2, 1
  addi t2, t2, 1
  srli t1, s8, 11
  remu t1, t1, t2
  sub s3, t1, s2
  li s4, 8
  li s5, 0
  sw s9, 4(sp)
  sw s8, 8(sp)
  andi t2, s9, 2
  bnez t2, 6f
  jal ra, w_postm_lbu
  j 7f
6:
  jal ra, w_prem_lbu
7:
  lw s9, 4(sp)
  lw s8, 8(sp)
  beqz a0, 8f
  li a0, 35
  j od_finish
8:
  addi s9, s9, -1
  bnez s9, 3b

  /* ---- AXI space: modulo walks on a buffer the program wrote to AXI memory ---- */
  li t0, AXI_BUF
  li t1, 0x01234567
  li t2, 0x11111111
  li t3, 32
1:
  sw t1, 0(t0)
  add t1, t1, t2
  addi t0, t0, 4
  addi t3, t3, -1
  bnez t3, 1b
  fence
  li s0, AXI_BUF + 20
  li s3, -12
  li s1, AXI_BUF + 4
  li s2, 40
  li s4, 20
  li s5, 0
  jal ra, w_postm_lw
  check_eq a0, 0, 36
  li s0, AXI_BUF + 64
  li s3, 6
  li s1, AXI_BUF + 60
  li s2, 26
  li s4, 20
  li s5, 0
  jal ra, s_prem_sh
  check_eq a0, 0, 37

  /* ---- bit-reversed: odarmode bits of the walk registers (a2, a3, a4, a5 in the AR file) */
  li t0, (1 << 2) | (1 << 4) | (1 << 6) | (1 << 3)
  csrw CSR_ODARMODE, t0
  brwalks w_postm_lbu, xbuf, 1, 256, 40
  brwalks w_postm_lbu, ybuf, 1, 64, 41
  brwalks w_postm_lhu, xbuf, 2, 256, 42
  brwalks w_postm_lhu, ybuf, 2, 64, 43
  brwalks w_postm_lw,  xbuf, 4, 256, 44
  brwalks w_postm_lw,  ybuf, 4, 64, 45
  /* PREM over 8 words: 7 accesses (the eighth update leaves the word alignment) */
  walk w_prem_lw,   xbuf, 0, 16, 0, 0, 7, 1, 46
  /* the length and base registers are ignored under bit reverse */
  walk w_postm_lhu, ybuf, 0, 16, 4, 6, 16, 1, 47
  csrw CSR_ODARMODE, zero

  /* ---- indexed: no pointer update ---- */
  la t0, xbuf + 64
  arwr 1, ARSEL_A, t0
  li t1, 12
  arlw.x a0, 1, t1
  lw a1, 12(t0)
  bne a0, a1, fail50
  li t1, -63
  arlbu.x a0, 1, t1
  lbu a1, -63(t0)
  bne a0, a1, fail50
  arlh a0, 1, AM_IDXI, -32
  lh a1, -64(t0)
  bne a0, a1, fail50
  arlw a0, 1, AM_IDXI, 31
  lw a1, 124(t0)
  bne a0, a1, fail50
  arrd a2, 1, ARSEL_A
  bne a2, t0, fail50
  la t0, ybuf + 512
  arwr 7, ARSEL_A, t0
  li t1, -500
  arlh.x a0, 7, t1
  lh a1, -500(t0)
  bne a0, a1, fail51
  arlb a0, 7, AM_IDXI, -1
  lb a1, -1(t0)
  bne a0, a1, fail51
  li a3, 0x7e
  arsb a3, 7, AM_IDXI, 5
  lbu a1, 5(t0)
  bne a1, a3, fail51
  li a3, 0x1234
  li t1, 22
  arsh.x a3, 7, t1
  lhu a1, 22(t0)
  bne a1, a3, fail51
  arrd a2, 7, ARSEL_A
  bne a2, t0, fail51

  /* ---- stores ---- */
  walk s_postm_sw,  xbuf, 40, 8, 20, 36, 30, 0, 60
  walk s_prei_sh_m2, ybuf, 400, -4, 0, 0, 30, 0, 61
  walk s_prem_sw,   ybuf, 120, -12, 100, 44, 30, 0, 62
  li t0, (1 << 5)
  csrw CSR_ODARMODE, t0
  walk s_posti_sb_p8, xbuf + 256, 0, 8, 0, 0, 16, 1, 63
  csrw CSR_ODARMODE, zero

  /* ---- dual loads ---- */
  /* X modulo (+4 over 20 bytes), Y bit-reversed over 16 words */
  li t0, (1 << 1)
  csrw CSR_ODARMODE, t0
  la s0, xbuf + 12
  li s3, 4
  la s1, xbuf + 8
  li s2, 20
  li s5, 0
  la s7, ybuf
  li s8, 32
  li s9, 0
  li s10, 0
  li s11, 1
  li s4, 16
  jal ra, d_walk01
  check_eq a0, 0, 70
  /* X bit-reversed over 8 words, Y modulo with m = -4 */
  li t0, (1 << 6)
  csrw CSR_ODARMODE, t0
  la s0, xbuf + 128
  li s3, 16
  li s1, 0
  li s2, 0
  li s5, 1
  la s7, ybuf + 48
  li s8, -4
  la s9, ybuf + 40
  li s10, 44
  li s11, 0
  li s4, 8
  jal ra, d_walk63
  check_eq a0, 0, 71
  csrw CSR_ODARMODE, zero
  /* both linear, opposite directions, on the two ends of the buffers */
  la s0, xbuf
  li s3, 8
  li s1, 0
  li s2, 0
  li s5, 0
  la s7, ybuf + BUF_BYTES - 4
  li s8, -4
  li s9, 0
  li s10, 0
  li s11, 0
  li s4, 60
  jal ra, d_walk01
  check_eq a0, 0, 72

  OD_PASS

fail50:
  OD_FAIL(50)
fail51:
  OD_FAIL(51)

/* upd_sw: a0 = upd(a0, a1) with base a2, length a3, bit reverse when a4 != 0 (doc/isa.rst,
   address registers and update rules); uses t0 to t5 */
  .balign 4
upd_sw:
  beqz a4, 1f
  mv t1, a0
  rev32 t2, t1
  mv t1, a1
  rev32 t3, t1
  add t2, t2, t3
  rev32 a0, t2
  ret
1:
  add t0, a0, a1
  beqz a3, 4f
  add t1, a2, a3
  bltz a1, 2f
  bltu t0, t1, 4f
  sub t0, t0, a3
  j 4f
2:
  bgeu t0, a2, 4f
  add t0, t0, a3
4:
  mv a0, t0
  ret

  def_lwalk w_postm_lw,  2, arlw,  lw,  AM_POSTM, 0, 0, s3
  def_lwalk w_postm_lh,  3, arlh,  lh,  AM_POSTM, 0, 0, s3
  def_lwalk w_postm_lbu, 4, arlbu, lbu, AM_POSTM, 0, 0, s3
  def_lwalk w_postm_lhu, 6, arlhu, lhu, AM_POSTM, 0, 0, s3
  def_lwalk w_posti_lbu_p5, 1, arlbu, lbu, AM_POSTI, 5, 0, tp
  def_lwalk w_posti_lbu_m7, 5, arlbu, lbu, AM_POSTI, -7, 0, tp
  def_lwalk w_posti_lw_m3, 7, arlw, lw, AM_POSTI, -3, 0, tp
  def_lwalk w_posti_lw_p3, 0, arlw, lw, AM_POSTI, 3, 0, tp
  def_lwalk w_prem_lhu,  5, arlhu, lhu, AM_PREM, 0, 1, s3
  def_lwalk w_prem_lw,   2, arlw,  lw,  AM_PREM, 0, 1, s3
  def_lwalk w_prem_lbu,  7, arlbu, lbu, AM_PREM, 0, 1, s3
  def_lwalk w_prei_lw_p31, 3, arlw, lw, AM_PREI, 31, 1, tp
  def_lwalk w_prei_lh_m32, 1, arlh, lh, AM_PREI, -32, 1, tp
  def_lwalk w_prei_lh_m3, 7, arlh, lh, AM_PREI, -3, 1, tp
  def_swalk s_postm_sw,  2, arsw, lw,  AM_POSTM, 0, 0, s3
  def_swalk s_prei_sh_m2, 4, arsh, lhu, AM_PREI, -2, 1, tp
  def_swalk s_prem_sw,   6, arsw, lw,  AM_PREM, 0, 1, s3
  def_swalk s_prem_sh,   1, arsh, lhu, AM_PREM, 0, 1, s3
  def_swalk s_posti_sb_p8, 5, arsb, lbu, AM_POSTI, 8, 0, tp
  def_dwalk d_walk01, 0, 1
  def_dwalk d_walk63, 6, 3

  .data
  .balign 1024
xbuf:
  .space BUF_BYTES

  .section .ydata, "aw", @progbits
  .balign 1024
ybuf:
  .space BUF_BYTES
