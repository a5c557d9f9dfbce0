/* dsp_ld32: 32-bit loads at halfword-aligned DTCM addresses (doc/isa.rst, 32-bit loads in the
   DTCMs; doc/lsu.rst, DTCM loads). Every 32-bit load kind (LW, C.LW, C.LWSP, FLW, C.FLW,
   C.FLWSP, the address-register word load in every mode, each half of the dual load) in X and
   Y DTCM at both word parities (A[2:1] = 01 and 11: the halfwords in the two banks, in either
   order); the dual load with each half at each of the four halfword positions (16
   combinations); modulo buffers whose base and length are not powers of two, where the load at
   the last halfword wraps inside the access (upper halfword at the base), with the upper word
   in the other bank and in the same bank (the second read), in POSTM, POSTI, PREM and PREI, and
   the pointer update of the post-modify with the wrap; store-buffer forwarding into such loads
   (a store overlapping the lower word only, the upper word only, both, sub-word stores, the
   youngest store, the wrapped upper halfword, the dual load); the misaligned faults that
   remain (data-side ITCM, AXI space, core-local region, crossing the X and the Y DTCM end,
   odd addresses, stores and sub-word loads, a wrap to an odd address, a dual-load half in the
   ITCM) with mtval = the access address, no register written and no pointer updated; a
   halfword-aligned dual-load half in the wrong DTCM (access fault); predicated-off forms.
   Expected words are assembled by hand from the halfword patterns below (Xk = 0x1000 + k,
   Yk = 0x2000 + k, modulo buffers 0x3000 + k, 0x5000 + k and 0x4000 + k); the scoreboard
   compares every load with the reference model. */
#include "od_test.h"

#define PERIPH_BASE 0x00040000
#define AXI_ADDR    0x80000000

/* trap record (od_skip_handler): count, mcause, mtval against a symbol expression */
.macro expect_fault n, cause, sym, code
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, \n, \code
  lw t1, 4(t0)
  check_eq t1, \cause, (\code + 1)
  lw t1, 8(t0)
  check_eq_addr t1, \sym, (\code + 2)
.endm
/* the same with a numeric mtval */
.macro expect_fault_v n, cause, val, code
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, \n, \code
  lw t1, 4(t0)
  check_eq t1, \cause, (\code + 1)
  lw t1, 8(t0)
  check_eq t1, \val, (\code + 2)
.endm
.macro expect_count n, code
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, \n, \code
.endm
/* address register field from a symbol expression or a constant */
.macro ar_sym ar, sel, sym
  la t0, \sym
  arwr \ar, \sel, t0
.endm
.macro ar_val ar, sel, val
  li t0, \val
  arwr \ar, \sel, t0
.endm
/* pointer of ar against a symbol expression */
.macro check_ar ar, sym, code
  arrd t2, \ar, ARSEL_A
  check_eq_addr t2, \sym, \code
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_FP_INIT
  OD_TRAP_INIT od_skip_handler

  /* ---- 1. RV forms, X and Y, both word parities --------------------------------------- */
  la s0, xb
  la s1, yb
  lw a0, 2(s0)               /* halfwords 1 (bank of word 0) and 2 (word 1, other bank) */
  check_eq a0, 0x10021001, 10
  lw a0, 6(s0)               /* halfwords 3 (word 1) and 4 (word 2): the banks swapped */
  check_eq a0, 0x10041003, 11
  lw a0, 10(s0)
  check_eq a0, 0x10061005, 12
  lw a0, 14(s0)
  check_eq a0, 0x10081007, 13
  lw a0, 2(s1)
  check_eq a0, 0x20022001, 14
  lw a0, 6(s1)
  check_eq a0, 0x20042003, 15
  /* back to back, the result used at once (load-use on a halfword-aligned load) */
  lw a0, 2(s0)
  addi a0, a0, 1
  lw a1, 6(s1)
  add a0, a0, a1
  check_eq a0, 0x30063005, 16
  /* compressed forms */
  addi a1, s0, 2
  c.lw a0, 4(a1)             /* xb + 6 */
  check_eq a0, 0x10041003, 17
  addi a2, s1, 6
  c.lw a0, 0(a2)             /* yb + 6 */
  check_eq a0, 0x20042003, 18
  mv s2, sp
  addi sp, s0, 2
  c.lwsp a0, 8(sp)           /* xb + 10 */
  mv sp, s2
  check_eq a0, 0x10061005, 19
  /* F loads */
  flw fa0, 2(s1)
  fmv.x.w a0, fa0
  check_eq a0, 0x20022001, 20
  c.flw fa1, 4(a1)           /* xb + 6 */
  fmv.x.w a0, fa1
  check_eq a0, 0x10041003, 21
  mv s2, sp
  addi sp, s1, 2
  c.flwsp fa2, 12(sp)        /* yb + 14 */
  mv sp, s2
  fmv.x.w a0, fa2
  check_eq a0, 0x20082007, 22

  /* ---- 2. address-register word loads with modulo wrap --------------------------------- */
  /* xmod: base = 6 mod 8, length 14 (seven halfwords M0..M6 = 0x3000..0x3006): the last
     halfword is at word offset 2 (bank 0), the base at 6 (bank 1), so the wrapped upper word
     is in the other bank */
  ar_sym 0, ARSEL_A, xmod + 12
  ar_val 0, ARSEL_M, 2
  ar_sym 0, ARSEL_B, xmod
  ar_val 0, ARSEL_L, 14
  arlw a0, 0, AM_POSTM       /* {M0, M6}; a <- xmod + 14 - 14 */
  check_eq a0, 0x30003006, 30
  check_ar 0, xmod, 31
  arlw a0, 0, AM_POSTM       /* no wrap: {M1, M0}; a <- xmod + 2 */
  check_eq a0, 0x30013000, 32
  check_ar 0, xmod + 2, 33
  /* POSTI +1 word at the last halfword: a <- xmod + 16 - 14 */
  ar_sym 1, ARSEL_A, xmod + 12
  ar_sym 1, ARSEL_B, xmod
  ar_val 1, ARSEL_L, 14
  arlw a0, 1, AM_POSTI, 1
  check_eq a0, 0x30003006, 34
  check_ar 1, xmod + 2, 35
  /* PREM m = 2 from xmod + 10: access at xmod + 12, upper halfword upd(a, 4) = xmod */
  ar_sym 2, ARSEL_A, xmod + 10
  ar_val 2, ARSEL_M, 2
  ar_sym 2, ARSEL_B, xmod
  ar_val 2, ARSEL_L, 14
  arlw a0, 2, AM_PREM
  check_eq a0, 0x30003006, 36
  check_ar 2, xmod + 12, 37
  /* PREI -1 word from xmod + 2: access at upd(a, -4) = xmod + 12, upper at upd(a, -2) = xmod */
  ar_sym 3, ARSEL_A, xmod + 2
  ar_sym 3, ARSEL_B, xmod
  ar_val 3, ARSEL_L, 14
  arlw a0, 3, AM_PREI, -1
  check_eq a0, 0x30003006, 38
  check_ar 3, xmod + 12, 39
  /* IDXI and IDXR: A2 = A + 2, no wrap: the halfword after the buffer (0x9999) */
  ar_sym 4, ARSEL_A, xmod + 8
  ar_sym 4, ARSEL_B, xmod
  ar_val 4, ARSEL_L, 14
  arlw a0, 4, AM_IDXI, 1
  check_eq a0, 0x99993006, 40
  li a3, 4
  arlw.x a0, 4, a3
  check_eq a0, 0x99993006, 41
  check_ar 4, xmod + 8, 42
  /* xmod2: base = 4 mod 8, length 12 (N0..N5 = 0x5000..0x5005): the last halfword (offset 6)
     and the base (offset 4) are in bank 1, different words: the second read */
  ar_sym 5, ARSEL_A, xmod2 + 10
  ar_val 5, ARSEL_M, 2
  ar_sym 5, ARSEL_B, xmod2
  ar_val 5, ARSEL_L, 12
  arlw a0, 5, AM_POSTM
  check_eq a0, 0x50005005, 43
  check_ar 5, xmod2, 44
  arlw a1, 5, AM_POSTM       /* back to back after the second read */
  check_eq a1, 0x50015000, 45
  /* ymod: base = 2 mod 8, length 10 (P0..P4 = 0x4000..0x4004), walked backwards (m = -2):
     from its last halfword (offset 2, bank 0) the upper halfword wraps to the base (offset 2,
     bank 0, another word: the second read) */
  ar_sym 6, ARSEL_A, ymod + 8
  ar_val 6, ARSEL_M, -2
  ar_sym 6, ARSEL_B, ymod
  ar_val 6, ARSEL_L, 10
  arlw a0, 6, AM_POSTM       /* {P0, P4}; a <- ymod + 6 */
  check_eq a0, 0x40004004, 46
  check_ar 6, ymod + 6, 47
  arlw a0, 6, AM_POSTM       /* {P4, P3}; a <- ymod + 4 */
  check_eq a0, 0x40044003, 48
  /* two full passes of xmod with POSTM +2, one load per cycle, wrapping twice */
  ar_sym 0, ARSEL_A, xmod
  li a4, 0
  li a5, 14
1:
  arlw a0, 0, AM_POSTM
  add a4, a4, a0
  addi a5, a5, -1
  bnez a5, 1b
  /* 2 x sum over k of {M(k+1 mod 7), Mk} = 2 x (7 x 0x30003000 + 21 x 0x10001) */
  check_eq a4, 0xa02ca02a, 49
  check_ar 0, xmod, 50

  /* ---- 3. dual load: each half at each halfword position ---------------------------------- */
  /* Y at yb + 2j (m = 0), X walking xb + 0, 2, 4, 6 (m = 2): all 16 combinations */
  ar_val 0, ARSEL_M, 2
  arwr 0, ARSEL_B, zero
  arwr 0, ARSEL_L, zero
  arwr 1, ARSEL_M, zero
  arwr 1, ARSEL_L, zero
  li a4, 0
  li s3, 0
2:
  ar_sym 0, ARSEL_A, xb
  slli t1, s3, 1
  add t1, t1, s1
  arwr 1, ARSEL_A, t1
  dld a0, a1, 0, 1
  add a4, a4, a0
  add a4, a4, a1
  dld a0, a1, 0, 1
  add a4, a4, a0
  add a4, a4, a1
  dld a0, a1, 0, 1
  add a4, a4, a0
  add a4, a4, a1
  dld a0, a1, 0, 1
  add a4, a4, a0
  add a4, a4, a1
  addi s3, s3, 1
  li t1, 4
  bne s3, t1, 2b
  /* sum over i, j < 4 of {X(i+1), Xi} + {Y(j+1), Yj} */
  check_eq a4, 0x00530030, 60
  /* back-to-back dual loads at halfword addresses on both halves, results used at once */
  ar_sym 0, ARSEL_A, xb + 2
  ar_val 0, ARSEL_M, 4
  ar_sym 1, ARSEL_A, yb + 6
  ar_val 1, ARSEL_M, 4
  dld a0, a1, 0, 1
  dld a2, a3, 0, 1
  add a0, a0, a1             /* {X2, X1} + {Y4, Y3} */
  check_eq a0, 0x30063004, 61
  add a2, a2, a3             /* {X4, X3} + {Y6, Y5} */
  check_eq a2, 0x300a3008, 62
  /* both halves modulo and wrapping in the same instruction: X on xmod forward from its last
     halfword (other bank), Y on ymod backward from its last halfword (same bank: second
     read); pointers: X to the base, Y one halfword back */
  ar_sym 2, ARSEL_A, xmod + 12
  ar_val 2, ARSEL_M, 2
  ar_sym 2, ARSEL_B, xmod
  ar_val 2, ARSEL_L, 14
  ar_sym 3, ARSEL_A, ymod + 8
  ar_val 3, ARSEL_M, -2
  ar_sym 3, ARSEL_B, ymod
  ar_val 3, ARSEL_L, 10
  dld a0, a1, 2, 3
  check_eq a0, 0x30003006, 63
  check_eq a1, 0x40004004, 64
  check_ar 2, xmod, 65
  check_ar 3, ymod + 6, 66
  /* 35 more: five passes of xmod, seven of ymod backwards (each wraps every pass) */
  li a4, 0
  li a5, 35
3:
  dld a0, a1, 2, 3
  add a4, a4, a0
  add a4, a4, a1
  addi a5, a5, -1
  bnez a5, 3b
  check_ar 2, xmod, 67
  check_ar 3, ymod + 6, 68

  /* ---- 4. store-buffer forwarding into halfword-aligned loads --------------------------- */
  la s4, xfw                 /* words W0..W3 = 0x11111111, 0x22222222, 0x33333333, 0x44444444 */
  li t1, 0xaaaabbbb
  sw t1, 4(s4)               /* W1 */
  lw a0, 2(s4)               /* {lo W1 (stored), hi W0}: the store overlaps the upper word */
  check_eq a0, 0xbbbb1111, 70
  sw t1, 8(s4)               /* W2 */
  lw a0, 10(s4)              /* {lo W3, hi W2 (stored)}: the store overlaps the lower word */
  check_eq a0, 0x4444aaaa, 71
  li t2, 0x12345678
  li t3, 0x9abcdef0
  sw t2, 0(s4)
  sw t3, 4(s4)
  lw a0, 2(s4)               /* both words from the buffer */
  check_eq a0, 0xdef01234, 72
  li t2, 0x5555
  sh t2, 6(s4)               /* hi W1 = 0x5555 */
  li t2, 0x66
  sb t2, 9(s4)               /* W2 byte 1 */
  lw a0, 6(s4)               /* {lo W2 = 0x66bb, hi W1 = 0x5555} */
  check_eq a0, 0x66bb5555, 73
  li t2, 0x01010101
  li t3, 0x02020202
  sw t2, 12(s4)
  sw t3, 12(s4)              /* the youngest store wins */
  lw a0, 10(s4)              /* {lo W3 = 0x0202, hi W2 = 0xaaaa} */
  check_eq a0, 0x0202aaaa, 74
  /* the wrapped upper halfword from the store buffer: a halfword store to the base of xmod2,
     then the load at its last halfword (second read) */
  li t2, 0x7777
  la t3, xmod2
  sh t2, 0(t3)
  ar_sym 5, ARSEL_A, xmod2 + 10
  arlw a0, 5, AM_POSTM
  check_eq a0, 0x77775005, 75
  /* and in the other bank (xmod, base store) */
  li t2, 0x7878
  la t3, xmod
  sh t2, 0(t3)
  ar_sym 0, ARSEL_A, xmod + 12
  ar_val 0, ARSEL_M, 2
  ar_sym 0, ARSEL_B, xmod
  ar_val 0, ARSEL_L, 14
  arlw a0, 0, AM_POSTM
  check_eq a0, 0x78783006, 76
  /* dual load after stores to both halves' upper words */
  la s5, yfw                 /* Y words V0, V1 = 0x61616161, 0x62626262 */
  li t2, 0xcccc
  sh t2, 4(s4)               /* lo W1 */
  li t2, 0xdddd
  sh t2, 4(s5)               /* lo V1 */
  ar_sym 0, ARSEL_A, xfw + 2
  ar_val 0, ARSEL_M, 4
  arwr 0, ARSEL_B, zero
  arwr 0, ARSEL_L, zero
  ar_sym 1, ARSEL_A, yfw + 2
  ar_val 1, ARSEL_M, 4
  dld a0, a1, 0, 1
  check_eq a0, 0xcccc1234, 77
  check_eq a1, 0xdddd6161, 78

  /* ---- 5. faults that remain: misaligned, mtval = the access address --------------------- */
  li s6, 0x5a5a5a5a
  mv a0, s6
  la t4, itcm_word
  lw a0, 2(t4)               /* data-side ITCM */
  expect_fault 1, EXC_LOAD_MISALIGNED, itcm_word + 2, 100
  li t4, AXI_ADDR
  lw a0, 2(t4)               /* AXI space */
  expect_fault_v 2, EXC_LOAD_MISALIGNED, AXI_ADDR + 2, 110
  li t4, PERIPH_BASE
  lw a0, 6(t4)               /* core-local region */
  expect_fault_v 3, EXC_LOAD_MISALIGNED, PERIPH_BASE + 6, 120
  la t4, __xdtcm_end
  lw a0, -2(t4)              /* crosses the end of X DTCM */
  expect_fault 4, EXC_LOAD_MISALIGNED, __xdtcm_end - 2, 130
  la t4, __ydtcm_end
  lw a0, -2(t4)              /* crosses the end of Y DTCM */
  expect_fault 5, EXC_LOAD_MISALIGNED, __ydtcm_end - 2, 140
  lw a0, 1(s0)               /* odd */
  expect_fault 6, EXC_LOAD_MISALIGNED, xb + 1, 150
  lw a0, 7(s1)
  expect_fault 7, EXC_LOAD_MISALIGNED, yb + 7, 160
  lh a0, 3(s0)               /* sub-word loads keep natural alignment */
  expect_fault 8, EXC_LOAD_MISALIGNED, xb + 3, 170
  lhu a0, 1(s1)
  expect_fault 9, EXC_LOAD_MISALIGNED, yb + 1, 180
  check_eq a0, 0x5a5a5a5a, 185
  la t4, __xdtcm_end
  fli fa3, 0x3f800000
  flw fa3, -2(t4)            /* FLW crossing the X DTCM end */
  expect_fault 10, EXC_LOAD_MISALIGNED, __xdtcm_end - 2, 190
  check_f fa3, 0x3f800000, 195
  /* stores at halfword addresses stay misaligned and write nothing */
  sw s6, 2(s0)
  expect_fault 11, EXC_STORE_MISALIGNED, xb + 2, 200
  fsw fa3, 6(s1)
  expect_fault 12, EXC_STORE_MISALIGNED, yb + 6, 210
  sh s6, 1(s0)
  expect_fault 13, EXC_STORE_MISALIGNED, xb + 1, 220
  lw a0, 0(s0)
  check_eq a0, 0x10011000, 225
  lw a0, 4(s1)
  check_eq a0, 0x20032002, 226
  /* address-register word loads: linear across the X DTCM end, a wrap to an odd address
     (xmod with length 13: upper halfword at xmod + 14 - 13), ITCM at a halfword address;
     no pointer update */
  mv a0, s6
  ar_sym 7, ARSEL_A, __xdtcm_end - 2
  ar_val 7, ARSEL_M, 4
  arwr 7, ARSEL_B, zero
  arwr 7, ARSEL_L, zero
  arlw a0, 7, AM_POSTM
  expect_fault 14, EXC_LOAD_MISALIGNED, __xdtcm_end - 2, 230
  check_ar 7, __xdtcm_end - 2, 233
  ar_sym 7, ARSEL_A, xmod + 12
  ar_val 7, ARSEL_M, 2
  ar_sym 7, ARSEL_B, xmod
  ar_val 7, ARSEL_L, 13
  arlw a0, 7, AM_POSTM
  expect_fault 15, EXC_LOAD_MISALIGNED, xmod + 12, 240
  check_ar 7, xmod + 12, 243
  arlw a0, 7, AM_PREM        /* access at xmod + 14 - 13 = xmod + 1: odd */
  expect_fault 16, EXC_LOAD_MISALIGNED, xmod + 1, 250
  ar_sym 7, ARSEL_A, itcm_word + 2
  arwr 7, ARSEL_L, zero
  arlw a0, 7, AM_POSTI, 1
  expect_fault 17, EXC_LOAD_MISALIGNED, itcm_word + 2, 260
  check_ar 7, itcm_word + 2, 263
  check_eq a0, 0x5a5a5a5a, 265
  /* dual load: X half in the ITCM at a halfword address (misaligned), Y half across the Y DTCM
     end, X half reported first, a halfword-aligned X half in Y DTCM (access fault) */
  mv a1, s6
  ar_sym 2, ARSEL_A, itcm_word + 2
  arwr 2, ARSEL_L, zero
  ar_sym 3, ARSEL_A, yb + 2
  arwr 3, ARSEL_L, zero
  dld a0, a1, 2, 3
  expect_fault 18, EXC_LOAD_MISALIGNED, itcm_word + 2, 270
  ar_sym 2, ARSEL_A, xb + 2
  ar_sym 3, ARSEL_A, __ydtcm_end - 2
  dld a0, a1, 2, 3
  expect_fault 19, EXC_LOAD_MISALIGNED, __ydtcm_end - 2, 280
  ar_sym 2, ARSEL_A, __xdtcm_end - 2
  dld a0, a1, 2, 3
  expect_fault 20, EXC_LOAD_MISALIGNED, __xdtcm_end - 2, 290
  ar_sym 2, ARSEL_A, yb + 2
  ar_sym 3, ARSEL_A, yb + 6
  dld a0, a1, 2, 3
  expect_fault 21, EXC_LOAD_ACCESS, yb + 2, 300
  check_ar 2, yb + 2, 303
  check_ar 3, yb + 6, 304
  check_eq a0, 0x5a5a5a5a, 305
  check_eq a1, 0x5a5a5a5a, 306

  /* ---- 6. predicated off: no access, no fault, no update -------------------------------- */
  li a0, 0                   /* Z(a0) = 1 */
  ar_sym 0, ARSEL_A, xmod + 12
  ar_val 0, ARSEL_M, 2
  ar_sym 0, ARSEL_B, xmod
  ar_val 0, ARSEL_L, 14
  arlw a0, 0, AM_POSTM, 0, PRED_NZ
  check_eq a0, 0, 310
  check_ar 0, xmod + 12, 311
  ar_sym 2, ARSEL_A, __xdtcm_end - 2
  dld a0, a1, 2, 3, PRED_NZ  /* would fault */
  check_ar 2, __xdtcm_end - 2, 312
  check_eq a1, 0x5a5a5a5a, 313
  arlw a2, 7, AM_POSTI, 1, PRED_F(6)    /* static flag 6 clear: off (would fault) */
  check_ar 7, itcm_word + 2, 314
  expect_count 21, 315
  arlw a0, 0, AM_POSTM, 0, PRED_Z       /* on: {M0 = 0x7878 stored above, M6} */
  check_eq a0, 0x78783006, 316
  OD_PASS

  OD_SKIP_HANDLER

  .balign 4
itcm_word:
  .word 0x0badc0de, 0x0badc0de

  .data
  .balign 8
xb:
  .half 0x1000, 0x1001, 0x1002, 0x1003, 0x1004, 0x1005, 0x1006, 0x1007
  .half 0x1008, 0x1009, 0x100a, 0x100b, 0x100c, 0x100d, 0x100e, 0x100f
  .balign 8
  .half 0x9990, 0x9991, 0x9992
xmod:                        /* 6 mod 8 */
  .half 0x3000, 0x3001, 0x3002, 0x3003, 0x3004, 0x3005, 0x3006
  .half 0x9999
  .balign 8
  .half 0x9994, 0x9995
xmod2:                       /* 4 mod 8 */
  .half 0x5000, 0x5001, 0x5002, 0x5003, 0x5004, 0x5005
  .half 0x9998
  .balign 8
xfw:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444

  .section .ydata, "aw", @progbits
  .balign 8
yb:
  .half 0x2000, 0x2001, 0x2002, 0x2003, 0x2004, 0x2005, 0x2006, 0x2007
  .half 0x2008, 0x2009, 0x200a, 0x200b, 0x200c, 0x200d, 0x200e, 0x200f
  .balign 8
  .half 0x9980
ymod:                        /* 2 mod 8 */
  .half 0x4000, 0x4001, 0x4002, 0x4003, 0x4004
  .half 0x9989
  .balign 8
yfw:
  .word 0x61616161, 0x62626262
