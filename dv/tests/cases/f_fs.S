/* f_fs: mstatus.FS and SD (Registers page, mstatus.FS). FS resets to Off and SD to 0; misa
   reports F. While FS is Off every F instruction (OP-FP with an FPR or a GPR destination, the
   fused forms, FLW, FSW, C.FLW, C.FSW, C.FLWSP, C.FSWSP) and every access of fflags, frm and
   fcsr, reads included, is an illegal instruction with mtval = the instruction bits, and writes
   nothing. All four FS values can be written; from Initial or Clean, FS becomes Dirty (SD = 1)
   when an FPU instruction, an FLW or a write of an FP CSR commits, and stays as it is for FSW,
   C.FSW, C.FSWSP, reads of the FP CSRs, a trapping F instruction, a trap and MRET. Expected
   values worked from the Registers page; the scoreboard checks every record. Machine mode.
   Failure code = number of the check. */
#include "od_test.h"
#include "od_fp_test.h"

#define FS_MASK  0x6000
#define FS_OFF   0x0000
#define FS_INIT  0x2000
#define FS_CLEAN 0x4000
#define FS_DIRTY 0x6000

/* mstatus.FS must be fs and SD must be (fs == Dirty) */
.macro check_fs fs
  .set tc, tc + 1
  csrr t0, mstatus
  li t1, FS_MASK
  and t1, t0, t1
  check_eq t1, \fs, tc
  srli t1, t0, 31
  .if \fs == FS_DIRTY
  check_eq t1, 1, tc
  .else
  check_eq t1, 0, tc
  .endif
.endm

/* FS = fs (the mstatus write itself does not set Dirty) */
.macro set_fs fs
  li t0, FS_MASK
  csrc mstatus, t0
  li t0, \fs
  csrs mstatus, t0
.endm

/* the instruction must trap with illegal instruction and mtval = its bits; s7 counts the traps
   taken so far (od_skip_handler counts them in od_trap_rec) */
.macro ill insn:vararg
  .set tc, tc + 1
88:
  \insn
  addi s7, s7, 1
  lw t0, 0(s6)
  bne t0, s7, 87f
  lw t0, 4(s6)
  li t1, 2
  bne t0, t1, 87f
  la t1, 88b
  lhu t2, 0(t1)
  andi t3, t2, 3
  li t4, 3
  bne t3, t4, 85f
  lhu t3, 2(t1)
  slli t3, t3, 16
  or t2, t2, t3
85:
  lw t0, 8(s6)
  bne t0, t2, 87f
  j 86f
87:
  li a0, tc
  j od_finish
86:
.endm

/* from state fs, the instruction leaves FS at after */
.macro fs_case fs, after, insn:vararg
  set_fs \fs
  \insn
  check_fs \after
.endm

  .text
  .globl main
main:
  OD_TRAP_INIT od_skip_handler
  OD_FT_BEGIN
  la s6, od_trap_rec
  la s0, xbuf
  li s7, 0
  addi sp, sp, -16    /* c.flwsp/c.fswsp below use 0(sp) and 4(sp) */

  /* reset state */
  check_fs FS_OFF
  csrr t0, misa
  andi t0, t0, 0x20
  check_eq t0, 0x20, 100

  /* FS = Off: every F instruction and every FP CSR access is illegal */
  li a2, 0x12345678
  ill fadd.s f1, f2, f3
  ill fsqrt.s f1, f2
  ill fdiv.s f1, f2, f3, rtz
  ill feq.s a0, f1, f2
  ill fclass.s a0, f1
  ill fcvt.w.s a0, f1
  ill fcvt.s.w f1, a2
  ill fmv.x.w a0, f1
  ill fmv.w.x f1, a2
  ill fsgnj.s f1, f2, f3
  ill fmin.s f1, f2, f3
  ill fmadd.s f1, f2, f3, f4
  ill fnmadd.s f1, f2, f3, f4
  ill flw f1, 0(s0)
  ill fsw f1, 0(s0)
  ill c.flw f8, 0(s0)
  ill c.fsw f8, 4(s0)
  ill c.flwsp f9, 0(sp)
  ill c.fswsp f9, 4(sp)
  ill frflags a0
  ill frrm a0
  ill frcsr a0
  ill fsflags a2
  ill csrwi frm, 1
  ill csrw fcsr, a2
  ill csrs fflags, a2
  check_fs FS_OFF
  /* a0 (destination of the illegal feq/fclass/fcvt/fmv.x.w/CSR reads) was never written */
  check_eq a0, 0, 101
  /* the trapping FSW and C.FSW wrote nothing */
  lw t0, 0(s0)
  check_eq t0, 0x0badcafe, 102
  lw t0, 4(s0)
  check_eq t0, 0x0badcafe, 103

  /* FS = Initial: F executes; FSW and CSR reads keep Initial, the first write makes Dirty */
  set_fs FS_INIT
  check_fs FS_INIT
  fmv.w.x f1, a2      /* an FPU instruction: Dirty */
  check_fs FS_DIRTY
  set_fs FS_INIT
  fsw f1, 8(s0)
  check_fs FS_INIT
  frcsr a1
  frflags a1
  csrrs a1, frm, zero
  csrrsi a1, fflags, 0
  check_fs FS_INIT
  lw t0, 8(s0)
  check_eq t0, 0x12345678, 104

  /* every kind of instruction that sets Dirty, from Clean and from Initial */
  li a3, 0x3f800000
  fs_case FS_CLEAN, FS_DIRTY, flw f2, 12(s0)
  fs_case FS_CLEAN, FS_DIRTY, c.flw f8, 12(s0)
  fs_case FS_CLEAN, FS_DIRTY, c.flwsp f9, 0(sp)
  fs_case FS_CLEAN, FS_DIRTY, fadd.s f3, f2, f2
  fs_case FS_CLEAN, FS_DIRTY, fmadd.s f3, f2, f2, f2
  fs_case FS_CLEAN, FS_DIRTY, fdiv.s f3, f2, f2
  fs_case FS_CLEAN, FS_DIRTY, fsqrt.s f3, f2
  fs_case FS_CLEAN, FS_DIRTY, feq.s a1, f2, f2
  fs_case FS_CLEAN, FS_DIRTY, flt.s zero, f2, f2
  fs_case FS_CLEAN, FS_DIRTY, fclass.s a1, f2
  fs_case FS_CLEAN, FS_DIRTY, fmv.x.w a1, f2
  fs_case FS_CLEAN, FS_DIRTY, fcvt.wu.s a1, f2
  fs_case FS_CLEAN, FS_DIRTY, fcvt.s.wu f3, a3
  fs_case FS_CLEAN, FS_DIRTY, fsgnjx.s f3, f2, f2
  fs_case FS_CLEAN, FS_DIRTY, fmax.s f3, f2, f2
  fs_case FS_CLEAN, FS_DIRTY, fmv.w.x f3, a3
  fs_case FS_CLEAN, FS_DIRTY, csrw fflags, zero
  fs_case FS_CLEAN, FS_DIRTY, csrwi frm, 0
  fs_case FS_CLEAN, FS_DIRTY, csrrs a1, fcsr, a3
  fs_case FS_CLEAN, FS_DIRTY, csrrci a1, fflags, 1
  fs_case FS_INIT, FS_DIRTY, fnmsub.s f3, f2, f2, f2
  fs_case FS_INIT, FS_DIRTY, fcvt.w.s a1, f2
  fs_case FS_INIT, FS_DIRTY, fscsr zero
  /* ... and every kind that keeps Clean */
  fs_case FS_CLEAN, FS_CLEAN, fsw f2, 16(s0)
  fs_case FS_CLEAN, FS_CLEAN, c.fsw f8, 20(s0)
  fs_case FS_CLEAN, FS_CLEAN, c.fswsp f9, 4(sp)
  fs_case FS_CLEAN, FS_CLEAN, frcsr a1
  fs_case FS_CLEAN, FS_CLEAN, csrrc a1, fflags, zero
  fs_case FS_CLEAN, FS_CLEAN, csrrci a1, frm, 0
  /* a trapping F instruction (reserved rounding mode, misaligned FLW) changes nothing */
  set_fs FS_CLEAN
  ill .insn r 0x53, 5, 0x00, f3, f2, f2
  ill .insn r 0x53, 6, 0x00, f3, f2, f2
  check_fs FS_CLEAN
  flw f4, 1(s0)
  addi s7, s7, 1
  check_fs FS_CLEAN
  /* a trap and MRET keep FS (the skip handler returns with MRET) */
  ecall
  addi s7, s7, 1
  check_fs FS_CLEAN
  lw t0, 4(s6)
  check_eq t0, 11, 105
  /* Dirty and Off written directly */
  set_fs FS_DIRTY
  check_fs FS_DIRTY
  set_fs FS_OFF
  check_fs FS_OFF
  ill fadd.s f1, f1, f1
  ill frcsr a1
  /* the FPRs written before were kept while FS was Off */
  set_fs FS_INIT
  fmv.x.w a1, f1
  check_eq a1, 0x12345678, 106
  fmv.x.w a1, f2
  check_eq a1, 0x3f800000, 107
  check_fs FS_DIRTY
  /* sd alone in a write is ignored */
  li t0, 0x80000000
  csrc mstatus, t0
  check_fs FS_DIRTY
  set_fs FS_CLEAN
  li t0, 0x80000000
  csrs mstatus, t0
  check_fs FS_CLEAN
  addi sp, sp, 16
  OD_PASS

  OD_SKIP_HANDLER

  .data
  .balign 8
xbuf:
  .word 0x0badcafe, 0x0badcafe, 0, 0x3f800000, 0, 0
