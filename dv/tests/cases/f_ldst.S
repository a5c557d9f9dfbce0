/* f_ldst: FLW and FSW to X DTCM, Y DTCM and ITCM (both banks, positive and negative offsets),
   bit patterns unchanged (signaling NaN payloads, negative zero), store-to-load forwarding
   between FSW, SW, SB, LW, LB and FLW in every combination, and the compressed forms C.FLW,
   C.FSW, C.FLWSP and C.FSWSP; an FLW result used at once (load-use) and a result stored at once
   by FSW (define-use into the store data). Values worked by hand; the scoreboard checks every
   access against the model. User level: also compared with QEMU. */
#include "od_test.h"
#include "od_fp_test.h"

  .text
  .globl main
main:
  OD_FP_INIT
  la s0, xbuf
  la s1, ybuf
  la s2, ibuf
  la s3, rodata_word

  /* loads from every memory, both banks (word address bit 0) */
  flw f1, 0(s0)
  flw f2, 4(s0)
  flw f3, 0(s1)
  flw f4, 4(s1)
  flw f5, 0(s2)
  flw f6, 4(s2)
  flw f7, 0(s3)
  flw f8, 12(s0)
  fmv.x.w a0, f1
  check_eq a0, SNAN, 1
  fmv.x.w a0, f2
  check_eq a0, NZERO, 2
  fmv.x.w a0, f3
  check_eq a0, 0x7fa5a5a5, 3
  fmv.x.w a0, f4
  check_eq a0, 0xffc0ffee, 4
  fmv.x.w a0, f5
  check_eq a0, 0x00000001, 5
  fmv.x.w a0, f6
  check_eq a0, 0xdeadbeef, 6
  fmv.x.w a0, f7
  check_eq a0, 0x40490fdb, 7
  fmv.x.w a0, f8
  check_eq a0, ONE, 8
  /* negative offsets */
  addi s4, s0, 16
  flw f9, -16(s4)
  fmv.x.w a0, f9
  check_eq a0, SNAN, 9
  addi s5, s1, 8
  flw f10, -4(s5)
  fmv.x.w a0, f10
  check_eq a0, 0xffc0ffee, 10

  /* stores to every memory, read back with LW and FLW; payloads unchanged */
  fsw f1, 32(s0)
  fsw f4, 36(s0)
  fsw f3, 32(s1)
  fsw f2, 36(s1)
  fsw f6, 32(s2)
  fsw f5, 36(s2)
  lw a0, 32(s0)
  check_eq a0, SNAN, 20
  lw a0, 36(s0)
  check_eq a0, 0xffc0ffee, 21
  lw a0, 32(s1)
  check_eq a0, 0x7fa5a5a5, 22
  lw a0, 36(s1)
  check_eq a0, NZERO, 23
  lw a0, 32(s2)
  check_eq a0, 0xdeadbeef, 24
  lw a0, 36(s2)
  check_eq a0, 0x00000001, 25
  flw f11, 36(s2)
  flw f12, 32(s1)
  fmv.x.w a0, f11
  check_eq a0, 0x00000001, 26
  fmv.x.w a0, f12
  check_eq a0, 0x7fa5a5a5, 27
  fsw f9, -12(s4)
  lw a0, 4(s0)
  check_eq a0, SNAN, 28

  /* store-to-load forwarding: FSW then FLW and LW of the same word at once; SW then FLW;
     sub-word stores into a word then FLW; FSW then LB/LHU of its bytes */
  fli f13, 0x12345678
  fsw f13, 40(s0)
  flw f14, 40(s0)
  lw a1, 40(s0)
  fmv.x.w a0, f14
  check_eq a0, 0x12345678, 30
  check_eq a1, 0x12345678, 31
  li t0, 0xcafef00d
  sw t0, 44(s1)
  flw f15, 44(s1)
  fmv.x.w a0, f15
  check_eq a0, 0xcafef00d, 32
  li t0, 0x5a
  sb t0, 45(s1)
  li t0, 0x7788
  sh t0, 46(s1)
  flw f16, 44(s1)
  fmv.x.w a0, f16
  check_eq a0, 0x77885a0d, 33
  fsw f13, 48(s1)
  lb a0, 51(s1)
  check_eq a0, 0x12, 34
  lhu a0, 50(s1)
  check_eq a0, 0x1234, 35
  /* youngest of several stores to one word wins */
  fli f17, 0x11111111
  fli f18, 0x22222222
  fsw f17, 52(s0)
  sw t0, 52(s0)
  fsw f18, 52(s0)
  flw f19, 52(s0)
  fmv.x.w a0, f19
  check_eq a0, 0x22222222, 36

  /* load-use: an FLW result read by the next instruction; define-use into FSW data */
  flw f20, 12(s0)
  fadd.s f21, f20, f20
  fsw f21, 56(s0)
  lw a0, 56(s0)
  check_eq a0, TWO, 40
  flw f22, 12(s0)
  fmul.s f23, f22, f21
  fmadd.s f24, f23, f21, f22
  fsw f24, 60(s0)
  lw a0, 60(s0)
  check_eq a0, 0x40a00000, 41
  flw f25, 12(s0)
  fsw f25, 64(s0)
  lw a0, 64(s0)
  check_eq a0, ONE, 42
  flw f26, 12(s0)
  fmv.x.w a0, f26
  check_eq a0, ONE, 43
  flw f27, 12(s0)
  feq.s a0, f27, f25
  check_eq a0, 1, 44

  /* compressed forms (x8..x15, f8..f15; sp-relative) */
  mv s1, s0
  c.flw f8, 12(s1)
  c.flw f9, 0(s1)
  c.fsw f8, 68(s1)
  c.fsw f9, 72(s1)
  lw a0, 68(s0)
  check_eq a0, ONE, 50
  lw a0, 72(s0)
  check_eq a0, SNAN, 51
  addi sp, sp, -64
  fli f20, 0x3eaaaaab
  c.fswsp f20, 60(sp)
  c.fswsp f9, 0(sp)
  c.flwsp f21, 60(sp)
  c.flwsp f22, 0(sp)
  lw a0, 60(sp)
  check_eq a0, 0x3eaaaaab, 52
  fmv.x.w a0, f21
  check_eq a0, 0x3eaaaaab, 53
  fmv.x.w a0, f22
  check_eq a0, SNAN, 54
  c.flw f10, 124(s1)
  fmv.x.w a0, f10
  check_eq a0, 0x0badf00d, 55
  addi sp, sp, 64
  OD_PASS

  .section .rodata
  .balign 4
rodata_word:
  .word 0x40490fdb

  .data
  .balign 8
xbuf:
  .word SNAN, NZERO, 0, ONE
  .space 108
  .word 0x0badf00d
  .space 64

  .section .ydata, "aw", @progbits
  .balign 8
ybuf:
  .word 0x7fa5a5a5, 0xffc0ffee
  .space 120

  .section .idata, "aw", @progbits
  .balign 8
ibuf:
  .word 0x00000001, 0xdeadbeef
  .space 56
