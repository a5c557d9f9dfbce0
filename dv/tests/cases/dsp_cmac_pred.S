/* dsp_cmac_pred: the complex MAC (doc/isa.rst, Complex MAC) under predication, in the
   pipeline, and its illegal encodings.
   - Static predicates true and false; dynamic predicates Z, S, P, V and their inversions on the
     predicate register re = acc[2p] (also where im alone would decide otherwise); a
     predicated-off complex MAC writes neither accumulator and leaves V.
   - Back-to-back complex MACs on one pair with readers right behind (EXTRP, ACCRL, a dual MAC
     and MACL on the same accumulators, ACCMV), so every forwarding path of the pair is used.
   - Complex MACs paired with dual X/Y loads in both program orders (software-pipelined sums
     over six complex samples, integer with alternating conjugate on a2/a3, Q15 on a0/a1).
   - Reserved op4 1110 and 1111 (with every [8:7] value, predicated off too: decode precedes
     predication) and reserved predicate encodings raise illegal instruction with mtval = the
     instruction and write nothing.
   Expected values worked out by hand from the page (the sums of the dual-load section with a
   short computation of its formulas); the scoreboard checks every retired instruction against
   the reference model besides. Failure code = number of the check. */
#include "od_test.h"

.macro chk_acc a, value, code
  accrl t0, \a
  check_eq t0, \value, \code
.endm
.macro chk_acch a, value, code
  accrh t0, \a
  check_eq t0, \value, \code
.endm

/* the instruction must trap with illegal instruction, mtval = its bits */
.macro ill code, insn:vararg
  la t2, od_trap_rec
  lw s2, 0(t2)
88:
  \insn
  lw t0, 0(t2)
  addi s2, s2, 1
  bne t0, s2, 87f
  lw t0, 4(t2)
  li t1, EXC_ILLEGAL
  bne t0, t1, 87f
  la t1, 88b
  lw t1, 0(t1)
  lw t0, 8(t2)
  beq t0, t1, 86f
87:
  li a0, \code
  j od_finish
86:
.endm

  .option norvc
  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_TRAP_INIT od_skip_handler
  li s0, 0x00040003          /* x = 3 + 4j */
  li s1, 0x00060005          /* y = 5 + 6j: x y = -9 + 38j, x conj(y) = 39 + 2j */

  /* static predicates */
  flset 2
  cmul 0, s0, s1, PRED_NF(2)
  chk_acc 0, 0, 1
  cmul 0, s0, s1, PRED_F(2)
  chk_acc 0, 0xfffffff7, 2
  chk_acc 1, 38, 3
  /* dynamic predicates on re = a0 (-9: S, not Z, not P) */
  cmac 0, s0, s1, PRED_Z
  chk_acc 0, 0xfffffff7, 4
  cmac 0, s0, s1, PRED_S
  chk_acc 0, 0xffffffee, 5
  chk_acc 1, 76, 6
  cmac 0, s0, s1, PRED_P
  cmsu 0, s0, s1, PRED_NP
  chk_acc 0, 0xfffffff7, 7
  chk_acc 1, 38, 8
  /* the predicate register is re, not im: a2 = 0, a3 = 5 */
  accclr 2
  li t0, 5
  accwl 3, t0
  cmul 1, s0, s1, PRED_NZ
  chk_acc 3, 5, 9
  cmul 1, s0, s1, PRED_Z
  chk_acc 2, 0xfffffff7, 10
  chk_acc 3, 38, 11
  cmacj 1, s0, s1, PRED_NS
  chk_acc 2, 0xfffffff7, 12
  cmacj 1, s0, s1, PRED_NP
  chk_acc 2, 30, 13
  chk_acc 3, 40, 14
  /* V of re: a0 at the positive bound, CMSU adds 9 and saturates (V), a1 = 38 - 38 */
  li t0, -1
  accwl 0, t0
  li t0, 0x7f
  accwh 0, t0
  cmsu 0, s0, s1
  cmac 0, s0, s1, PRED_NV
  chk_acch 0, 0x7f, 15
  chk_acc 0, 0xffffffff, 16
  chk_acc 1, 0, 17
  csrr t0, CSR_ODFLAGS
  andi t0, t0, 0x300
  check_eq t0, 0x100, 18
  cmulj 0, s0, s1, PRED_V
  chk_acc 0, 39, 19
  chk_acc 1, 2, 20
  cmul 0, s0, s1, PRED_V
  chk_acc 0, 39, 21
  csrr t0, CSR_ODFLAGS
  andi t0, t0, 0x300
  check_eq t0, 0, 22
  /* a predicated-off complex MAC leaves V as it was: saturate a3, then an off CMUL on 1 */
  li t0, -1
  accwl 3, t0
  li t0, 0x7f
  accwh 3, t0
  accclr 2
  cmac 1, s0, s1
  cmul 1, s0, s1, PRED_NF(2)
  csrr t0, CSR_ODFLAGS
  srli t0, t0, 10
  andi t0, t0, 3
  check_eq t0, 2, 23
  chk_acc 2, 0xfffffff7, 24

  /* back-to-back on one pair, readers right behind */
  accclr 0
  accclr 1
  cmac 0, s0, s1
  cmac 0, s0, s1
  cmacj 0, s0, s1
  extrp t2, 0, 0, 0, 1
  check_eq t2, 0x004e0015, 25
  cmsu 0, s0, s1
  macd 0, s0, s1
  chk_acc 0, 45, 26
  chk_acc 1, 64, 27
  cmul 1, s0, s1
  accmv 0, 3
  macl 2, s0, s1
  cmac 1, s0, s1
  chk_acc 2, 0xfffffffd, 28
  chk_acc 3, 76, 29
  chk_acc 0, 38, 30
  cmulj 1, s0, s1
  extrp t3, 2, 1, 1, 0
  check_eq t3, 0x00010014, 31
  cmac 1, s0, s1
  cmsu 1, s0, s1
  cmsu 1, s0, s1
  accrl t4, 2
  accrl t5, 3
  check_eq t4, 48, 32
  check_eq t5, 0xffffffdc, 33

  /* dual loads paired with complex MACs: a2/a3 += sum x_k y_k (k even) or x_k conj(y_k) */
  la t0, cx
  arwr 0, ARSEL_A, t0
  li t0, 4
  arwr 0, ARSEL_M, t0
  arwr 1, ARSEL_M, t0
  la t0, cy
  arwr 1, ARSEL_A, t0
  accclr 2
  accclr 3
  dld a4, a5, 0, 1
  dld a6, a7, 0, 1
  cmac 1, a4, a5
  dld a4, a5, 0, 1
  cmacj 1, a6, a7
  dld a6, a7, 0, 1
  cmac 1, a4, a5
  dld a4, a5, 0, 1
  cmacj 1, a6, a7
  dld a6, a7, 0, 1
  cmac 1, a4, a5
  cmacj 1, a6, a7
  chk_acc 2, 0xc9961086, 34
  chk_acch 2, 0xffffffff, 35
  chk_acc 3, 0x67160bfb, 36
  chk_acch 3, 0xffffffff, 37
  /* Q15 on a0/a1, the complex MAC first and the dual load after it */
  la t0, cx
  arwr 0, ARSEL_A, t0
  la t0, cy
  arwr 1, ARSEL_A, t0
  dld a4, a5, 0, 1
  dld a6, a7, 0, 1
  cmul.f 0, a4, a5
  dld a4, a5, 0, 1
  cmac.f 0, a6, a7
  dld a6, a7, 0, 1
  cmac.f 0, a4, a5
  dld a4, a5, 0, 1
  cmac.f 0, a6, a7
  dld a6, a7, 0, 1
  cmac.f 0, a4, a5
  cmac.f 0, a6, a7
  chk_acc 0, 0xcf4f2908, 38
  chk_acch 0, 0xffffffff, 39
  chk_acc 1, 0x6a0f27c2, 40
  chk_acch 1, 0xffffffff, 41
  csrr t0, CSR_ODFLAGS
  andi t0, t0, 0x300
  check_eq t0, 0, 42

  /* reserved op4 1110 and 1111, reserved predicates: illegal, nothing written */
  li t0, 0x1234
  accwl 0, t0
  accwl 1, t0
  accwl 2, t0
  accwl 3, t0
  ill 50, od_mac 14, 0, 0, s0, s1, 0
  ill 51, od_mac 14, 1, 1, s0, s1, 0
  ill 52, od_mac 14, 0, 2, s0, s1, 0
  ill 53, od_mac 14, 1, 3, s0, s1, 0
  ill 54, od_mac 15, 0, 0, s0, s1, 0
  ill 55, od_mac 15, 1, 1, s0, s1, 0
  ill 56, od_mac 15, 0, 2, s0, s1, PRED_F(7)
  ill 57, od_mac 15, 1, 3, s0, s1, PRED_Z
  ill 58, od_mac 14, 0, 0, s0, s1, PRED_NF(2)
  ill 59, cmac 0, s0, s1, 0x08
  ill 60, cmulj.f 1, s0, s1, 0x05
  ill 61, cmsu 0, s0, s1, 0x0e
  chk_acc 0, 0x1234, 62
  chk_acc 1, 0x1234, 63
  chk_acc 2, 0x1234, 64
  chk_acc 3, 0x1234, 65
  la t2, od_trap_rec
  lw t0, 0(t2)
  check_eq t0, 12, 66
  OD_PASS

  OD_SKIP_HANDLER

  .data
  .balign 4
cx:
  .word 0xf83003e8, 0x30398000, 0x7fff7fff, 0x0007fffb, 0xfe70012c, 0xef1ffb2e
  .section .ydata, "aw", @progbits
  .balign 4
cy:
  .word 0x05dcf448, 0xb1e04e20, 0x80008000, 0xfff50009, 0x0058ffb3, 0x04d210e1
