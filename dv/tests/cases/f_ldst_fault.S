/* f_ldst_fault: FLW and FSW to AXI space through the BIU (store, load back, store-to-load
   order), misaligned FLW, FSW, C.FLW and C.FSWSP (address-misaligned, mtval = the address),
   and FLW/FSW to the core-local region (access faults). A faulting FLW writes no FPR, a
   faulting FSW writes no memory, and neither accrues a flag. od_skip_handler resumes after
   the faulting instruction. Machine mode. */
#include "od_test.h"
#include "od_fp_test.h"

/* the last trap: count, mcause and mtval against the expected ones */
.macro check_trap count, cause, tval, code
  lw t0, 0(s6)
  check_eq t0, \count, \code
  lw t0, 4(s6)
  check_eq t0, \cause, \code + 1
  lw t0, 8(s6)
  check_eq t0, \tval, \code + 2
.endm
/* the same with mtval a symbol expression */
.macro check_trap_a count, cause, tval, code
  lw t0, 0(s6)
  check_eq t0, \count, \code
  lw t0, 4(s6)
  check_eq t0, \cause, \code + 1
  lw t0, 8(s6)
  check_eq_addr t0, \tval, \code + 2
.endm

  .text
  .globl main
main:
  OD_TRAP_INIT od_skip_handler
  OD_FP_INIT
  la s6, od_trap_rec
  li s0, 0x80000000
  la s1, xbuf
  fli f1, SNAN
  fli f2, 0x3fc00000
  fli f3, NZERO

  /* AXI space: FSW then FLW and LW back, FSW after SW, a burst of FSWs then FLWs */
  sw zero, 0(s0)
  fsw f1, 0(s0)
  flw f4, 0(s0)
  lw a0, 0(s0)
  check_eq a0, SNAN, 1
  fmv.x.w a0, f4
  check_eq a0, SNAN, 2
  li t0, 0x01020304
  sw t0, 8(s0)
  fsw f2, 8(s0)
  flw f5, 8(s0)
  fmv.x.w a0, f5
  check_eq a0, 0x3fc00000, 3
  fsw f1, 16(s0)
  fsw f2, 20(s0)
  fsw f3, 24(s0)
  fsw f4, 28(s0)
  flw f6, 28(s0)
  flw f7, 24(s0)
  flw f8, 20(s0)
  flw f9, 16(s0)
  fadd.s f10, f8, f8
  fmv.x.w a0, f6
  check_eq a0, SNAN, 4
  fmv.x.w a0, f7
  check_eq a0, NZERO, 5
  fmv.x.w a0, f9
  check_eq a0, SNAN, 6
  fmv.x.w a0, f10
  check_eq a0, 0x40400000, 7
  lbu a0, 23(s0)
  check_eq a0, 0x3f, 8
  check_fflags 0, 9

  /* misaligned FLW at offsets 1 and 3 and at a halfword address crossing the X DTCM end:
     cause 4, the FPR keeps its value */
  fli f11, 0x11111111
  flw f11, 1(s1)
  check_trap_a 1, 4, xbuf + 1, 10
  la t1, __xdtcm_end
  flw f11, -2(t1)
  check_trap_a 2, 4, __xdtcm_end - 2, 13
  flw f11, 3(s1)
  check_trap_a 3, 4, xbuf + 3, 16
  check_f f11, 0x11111111, 19
  /* misaligned FSW: cause 6, memory unchanged */
  fsw f1, 6(s1)
  check_trap_a 4, 6, xbuf + 6, 20
  lw a0, 4(s1)
  check_eq a0, 0x55667788, 23
  lw a0, 8(s1)
  check_eq a0, 0x99aabbcc, 24
  /* misaligned in AXI space: the alignment check comes first */
  flw f11, 2(s0)
  check_trap 5, 4, 0x80000002, 25
  fsw f1, 1(s0)
  check_trap 6, 6, 0x80000001, 28
  /* compressed forms with a misaligned base */
  addi a4, s1, 1
  c.flw f12, 4(a4)
  check_trap_a 7, 4, xbuf + 5, 31
  mv t1, sp
  addi sp, sp, -30
  c.fswsp f1, 4(sp)
  mv sp, t1
  check_trap_a 8, 6, __stack_top - 26, 34
  /* the core-local region, offsets outside the register map: load and store access faults */
  li s3, 0x00044000
  flw f11, 0(s3)
  check_trap 9, 5, 0x00044000, 37
  fsw f1, 16(s3)
  check_trap 10, 7, 0x00044010, 40
  check_f f11, 0x11111111, 43
  check_fflags 0, 44
  /* a faulting FLW right before a dependent FADD: the FADD reads the old f11 */
  fli f13, ONE
  flw f11, 1(s1)
  fadd.s f14, f11, f13
  check_f f14, 0x3f800000, 45
  check_fflags FNX, 46
  OD_PASS

  OD_SKIP_HANDLER

  .data
  .balign 8
xbuf:
  .word 0x11223344, 0x55667788, 0x99aabbcc, 0xddeeff00
