/* f_bf16_illegal: legality, predication and FP state of the BF16 operations (doc/isa.rst, BF16
   operations; Registers page, mstatus.FS).
   - Illegal instruction (mtval = the instruction, nothing written, no flag accrued) for BFDOT,
     BFCVT.BF16.S and BFCVT.S.BF16 while mstatus.FS is Off (also predicated off: decode precedes
     predication), while frm holds 5, 6 or 7 (BFCVT.S.BF16 included, though exact), for the
     reserved BFCVT.S.BF16 selectors 2 to 31, for dynamic predicates on BFDOT and BFCVT.S.BF16
     (no predicate register) and for the reserved predicate encodings.
   - Legal: frm = 4 (RMM); dynamic predicates on BFCVT.BF16.S (its GPR rd), true and false.
   - A predicated-off BF16 instruction writes no register, accrues no flag and leaves FS as it
     is (Clean); an executed one sets FS Dirty (SD = 1), BFCVT.BF16.S with its GPR destination
     and BFCVT.S.BF16 included, and accrues its flags into fflags.
   Expected behaviour from the page; the scoreboard checks every record against the reference
   model besides. Machine mode. Failure code = number of the check. */
#include "od_test.h"

#define FS_MASK  0x6000
#define FS_CLEAN 0x4000
#define FS_DIRTY 0x6000

/* the instruction must trap with illegal instruction and mtval = its bits */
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

/* the three BF16 forms with the predicate given must all trap */
.macro ill3 code, pred
  ill \code, bfdot f5, a0, a1, \pred
  ill \code + 1, bfcvt.bf16.s a3, f1, f2, \pred
  ill \code + 2, bfcvt.s.bf16 f5, a0, 1, \pred
.endm

/* FS = fs */
.macro set_fs fs
  li t0, FS_MASK
  csrc mstatus, t0
  li t0, \fs
  csrs mstatus, t0
.endm

/* mstatus.FS must be fs */
.macro chk_fs fs, code
  csrr t0, mstatus
  li t1, FS_MASK
  and t0, t0, t1
  check_eq t0, \fs, \code
.endm

  .option norvc
  .text
  .globl main
main:
  OD_DSP_INIT
  OD_TRAP_INIT od_skip_handler
  OD_FP_INIT
  li a0, 0x3f803f80          /* {1, 1} */
  li a1, 0x7f813f80          /* {sNaN, 1}: an executed BFDOT raises NV */
  li a3, 0x12345678
  fli f1, 0x3f808000         /* 1 + 2^-8: BFCVT.BF16.S raises NX */
  fli f2, 0x40000000
  fli f5, 0x0badf00d
  csrw fflags, zero

  /* FS Off: every form, unpredicated and predicated off */
  set_fs 0
  ill3 1, 0
  ill3 4, PRED_F(5)
  ill3 7, PRED_NF(5)
  set_fs FS_CLEAN
  /* reserved frm 5, 6, 7 */
  fsrmi 5
  ill3 10, 0
  fsrmi 6
  ill3 13, 0
  fsrmi 7
  ill3 16, PRED_F(1)
  fsrmi 0
  set_fs FS_CLEAN
  /* reserved selectors of BFCVT.S.BF16 */
  ill 20, bfcvt.s.bf16 f5, a0, 2
  ill 21, bfcvt.s.bf16 f5, a0, 3
  ill 22, bfcvt.s.bf16 f5, a0, 16
  ill 23, bfcvt.s.bf16 f5, a0, 31
  ill 24, bfcvt.s.bf16 f5, a0, 2, PRED_NF(0)
  /* dynamic predicates: no predicate register for BFDOT and BFCVT.S.BF16 */
  ill 30, bfdot f5, a0, a1, PRED_Z
  ill 31, bfdot f5, a0, a1, PRED_NZ
  ill 32, bfdot f5, a0, a1, PRED_S
  ill 33, bfdot f5, a0, a1, PRED_NV
  ill 34, bfdot f5, a0, a1, PRED_P
  ill 35, bfcvt.s.bf16 f5, a0, 0, PRED_Z
  ill 36, bfcvt.s.bf16 f5, a0, 1, PRED_NS
  ill 37, bfcvt.s.bf16 f5, a0, 0, PRED_V
  ill 38, bfcvt.s.bf16 f5, a0, 1, PRED_NP
  /* reserved predicate encodings on every form */
  ill3 40, 0x08
  ill3 43, 0x05
  ill3 46, 0x0e
  ill3 49, 0x0f
  /* nothing written, no flag, FS still Clean */
  chk_fs FS_CLEAN, 63
  frflags t0
  check_eq t0, 0, 62
  check_eq a3, 0x12345678, 61
  check_f f5, 0x0badf00d, 60
  la t2, od_trap_rec
  lw t0, 0(t2)
  check_eq t0, 44, 64
  set_fs FS_CLEAN

  /* predicated off (static flag f5 = 0): no write, no flag, FS stays Clean */
  bfdot f5, a0, a1, PRED_F(5)
  bfcvt.bf16.s a3, f1, f2, PRED_F(5)
  bfcvt.s.bf16 f5, a1, 0, PRED_F(5)
  chk_fs FS_CLEAN, 73
  frflags t0
  check_eq t0, 0, 72
  check_eq a3, 0x12345678, 71
  check_f f5, 0x0badf00d, 70
  set_fs FS_CLEAN
  /* dynamic predicates on BFCVT.BF16.S test its rd: a3 is positive */
  bfcvt.bf16.s a3, f1, f2, PRED_Z
  bfcvt.bf16.s a3, f1, f2, PRED_S
  check_eq a3, 0x12345678, 74
  chk_fs FS_CLEAN, 75
  bfcvt.bf16.s a3, f1, f2, PRED_P
  check_eq a3, 0x40003f80, 76
  check_fflags FNX, 77
  chk_fs FS_DIRTY, 78
  /* a3 is now positive and nonzero: NZ true, NP false */
  bfcvt.bf16.s a3, f2, f1, PRED_NP
  check_eq a3, 0x40003f80, 79
  bfcvt.bf16.s a3, f2, f1, PRED_NZ
  check_eq a3, 0x3f804000, 80
  /* x0 as the predicate register: Z = 1 */
  bfcvt.bf16.s zero, f1, f2, PRED_Z
  check_fflags FNX, 81
  /* each executed form sets FS Dirty from Clean and accrues its flags */
  set_fs FS_CLEAN
  bfdot f5, a0, a1, PRED_NF(5)
  chk_fs FS_DIRTY, 83
  check_f f5, 0x7fc00000, 82
  set_fs FS_CLEAN
  bfcvt.s.bf16 f6, a0, 1
  chk_fs FS_DIRTY, 85
  check_f f6, 0x3f800000, 84
  set_fs FS_CLEAN
  bfcvt.bf16.s a4, f1, f1
  check_eq a4, 0x3f803f80, 86
  chk_fs FS_DIRTY, 87
  frflags t0
  check_eq t0, FNV | FNX, 88
  /* frm = 4 (RMM) is legal and rounds the tie away */
  fsrmi 4
  bfcvt.bf16.s a4, f1, f1
  check_eq a4, 0x3f813f81, 89
  fsrmi 0
  la t2, od_trap_rec
  lw t0, 0(t2)
  check_eq t0, 44, 90
  OD_PASS

  OD_SKIP_HANDLER
