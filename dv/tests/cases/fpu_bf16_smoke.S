/* fpu_bf16_smoke: directed smoke program of the BF16 operations in the pipeline (FPU page,
   BF16 operations). BFDOT with exact and inexact results, back-to-back BFDOTs on one fd
   (define-use interlock), GPR operands forwarded from the ALU, the exact cancellation of fd
   and a product with a tiny third term, a far third pair that cancels exactly or not (RDN),
   BFCVT.BF16.S consumed at once by the ALU (late GPR writer), BFCVT.S.BF16 of both halves,
   and a predicated-off BFDOT (no FPR write, no fflags, FS unchanged). Expected values from an
   exact rational computation of the Instruction set page's semantics, not from the design.
   Machine mode. Failure code = number of the check. */
#include "od_test.h"
#include "od_fp_test.h"

/* BF16 operations (custom-0, f3 = 101): pred, f2, rs2, rs1, rd */
#define BF_INSN(pred, f2, rs2, rs1, rd) \
  (((pred) << 27) | ((f2) << 25) | ((rs2) << 20) | ((rs1) << 15) | (5 << 12) | ((rd) << 7) | 0x0b)
/* CMPEQ f[fd] = (rs1 == rs2) (custom-3, f3 = 000, op4 = 0000) */
#define CMPEQ_INSN(fd, rs2, rs1) (((rs2) << 20) | ((rs1) << 15) | ((fd) << 7) | 0x7b)

#define X_S2 18
#define X_S3 19
#define X_S4 20
#define X_S5 21
#define X_A1 11

  .text
  .globl main
main:
  OD_FP_INIT

  /* 1: f1 = 1 + 1.5 * 2 + 2 * 3 = 10 */
  li s2, 0x3fc04000
  li s3, 0x40004040
  fli f1, ONE
  .insn 4, BF_INSN(0, 1, X_S3, X_S2, 1)
  check_f f1, 0x41200000, 1
  check_fflags 0, 2

  /* 3: two more BFDOTs on f1 back to back: 19, 28 */
  .insn 4, BF_INSN(0, 1, X_S3, X_S2, 1)
  .insn 4, BF_INSN(0, 1, X_S3, X_S2, 1)
  check_f f1, 0x41e00000, 3

  /* 4: operands from the ALU right before: f2 = 0 + 1 * 1 + 1 * 1 */
  li s4, 0x3f80
  slli t0, s4, 16
  or s4, s4, t0
  addi s5, s4, 0
  .insn 4, BF_INSN(0, 1, X_S5, X_S4, 2)
  check_f f2, 0x40000000, 4

  /* 5: inexact: 2^24 + 2 * (1 + 2^-7)^2 rounds to 2^24 + 2 (NX) */
  li s2, 0x3f813f81
  fli f3, 0x4b800000
  .insn 4, BF_INSN(0, 1, X_S2, X_S2, 3)
  check_f f3, 0x4b800001, 5
  check_fflags FNX, 6

  /* 7: fd = -(1.5 * 2) cancels exactly; the result is 2^-100 * 1, exact */
  li s2, 0x3fc00d80
  li s3, 0x40003f80
  fli f4, 0xc0400000
  .insn 4, BF_INSN(0, 1, X_S3, X_S2, 4)
  check_f f4, 0x0d800000, 7
  check_fflags 0, 8

  /* 9: fd = 1, products +2^-60 and -2^-60: exactly 1; with -2^-60 * (1 + 2^-7) under RDN
     1 - 2^-24 (NX), under RNE 1 (NX) */
  li s2, 0x2180a180
  li s3, 0x3f803f80
  fli f5, ONE
  .insn 4, BF_INSN(0, 1, X_S3, X_S2, 5)
  check_f f5, ONE, 9
  check_fflags 0, 10
  li s2, 0x2180a181
  fli f6, ONE
  li t0, 2
  csrw frm, t0
  .insn 4, BF_INSN(0, 1, X_S3, X_S2, 6)
  csrw frm, zero
  check_f f6, 0x3f7fffff, 11
  check_fflags FNX, 12
  fli f7, ONE
  .insn 4, BF_INSN(0, 1, X_S3, X_S2, 7)
  check_f f7, ONE, 13
  check_fflags FNX, 14

  /* 15: BFCVT.BF16.S a1 = {bf16(28), bf16(1/3)}, used by the ALU at once */
  fli f8, 0x3eaaaaab
  .insn 4, BF_INSN(0, 2, 1, 8, X_A1)
  addi t0, a1, 1
  check_eq t0, 0x41e03eac, 15
  check_fflags FNX, 16

  /* 17: BFCVT.S.BF16 of both halves of a1 */
  .insn 4, BF_INSN(0, 3, 0, X_A1, 9)
  .insn 4, BF_INSN(0, 3, 1, X_A1, 10)
  check_f f9, 0x3eab0000, 17
  check_f f10, 0x41e00000, 18
  check_fflags 0, 19

  /* 20: predicated off (static flag f0 set, condition not f0): no write, no flags, FS stays
     Clean; then the same BFDOT on f0 writes and sets FS Dirty */
  .insn 4, CMPEQ_INSN(0, 0, 0)
  li s2, 0x3f813f81
  fli f11, 0x4b800000
  li t0, 0x6000
  csrc mstatus, t0
  li t0, 0x4000
  csrs mstatus, t0
  .insn 4, BF_INSN(0x18, 1, X_S2, X_S2, 11)
  csrr t1, mstatus
  li t0, 0x6000
  and t1, t1, t0
  check_eq t1, 0x4000, 20
  csrr t1, fflags
  check_eq t1, 0, 21
  fmv.x.w t1, f11
  check_eq t1, 0x4b800000, 22
  .insn 4, BF_INSN(0x10, 1, X_S2, X_S2, 11)
  csrr t1, mstatus
  li t0, 0x6000
  and t1, t1, t0
  check_eq t1, 0x6000, 23
  check_f f11, 0x4b800001, 24
  check_fflags FNX, 25

  OD_PASS
