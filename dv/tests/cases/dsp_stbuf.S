/* dsp_stbuf: stores and loads around the store buffer and the bank read-modify-write:
   sub-word stores to every byte and halfword of words in both banks followed by loads (RMW in
   the bank controller, forwarding from the buffer), store-to-load forwarding with full and
   partial overlap (load inside a store, load covering several stores, youngest store wins),
   a full store buffer (more consecutive stores than entries, to X, Y and ITCM) followed by
   loads in reverse order, stores followed by AR and dual loads of the same bytes, and a loop of
   dependent store/load pairs. */
#include "od_test.h"
  .text
  .globl main
main:
  OD_DSP_INIT
  la s0, xbuf
  la s1, ybuf
  la s2, ibuf
  /* sub-word stores then loads, both banks (word 0 bank 0, word 1 bank 1) */
  sw zero, 0(s0)
  sw zero, 4(s0)
  li t0, 0xa1
  sb t0, 0(s0)
  li t0, 0xb2
  sb t0, 5(s0)
  li t0, 0xc3
  sb t0, 2(s0)
  li t0, 0xd4
  sb t0, 7(s0)
  lw a0, 0(s0)
  check_eq a0, 0x00c300a1, 1
  lw a0, 4(s0)
  check_eq a0, 0xd400b200, 2
  li t0, 0x1234
  sh t0, 2(s0)
  lw a0, 0(s0)
  check_eq a0, 0x123400a1, 3
  lbu a0, 3(s0)
  check_eq a0, 0x12, 4
  /* forwarding: load inside a store */
  li t0, 0x89abcdef
  sw t0, 8(s1)
  lb a0, 9(s1)
  check_eq a0, 0xffffffcd, 5
  lhu a0, 10(s1)
  check_eq a0, 0x89ab, 6
  /* partial overlap: byte store into a word just stored, then word load (merge) */
  sw t0, 12(s1)
  li t1, 0x55
  sb t1, 14(s1)
  lw a0, 12(s1)
  check_eq a0, 0x8955cdef, 7
  /* load covering two halfword stores to different halves */
  li t1, 0x1111
  sh t1, 16(s1)
  li t1, 0x2222
  sh t1, 18(s1)
  lw a0, 16(s1)
  check_eq a0, 0x22221111, 8
  /* youngest store wins: three stores to one word */
  li t1, 1
  sw t1, 20(s1)
  li t1, 2
  sw t1, 20(s1)
  li t1, 0x3
  sb t1, 21(s1)
  lw a0, 20(s1)
  check_eq a0, 0x00000302, 9
  /* load-use of a forwarded value */
  li t1, 40
  sw t1, 24(s1)
  lw a0, 24(s1)
  addi a0, a0, 2
  check_eq a0, 42, 10

  /* full store buffer: eight consecutive stores, then loads in reverse order */
  li t0, 0x100
  sw t0, 32(s0)
  addi t0, t0, 1
  sw t0, 32(s1)
  addi t0, t0, 1
  sw t0, 36(s0)
  addi t0, t0, 1
  sw t0, 8(s2)
  addi t0, t0, 1
  sh t0, 40(s0)
  addi t0, t0, 1
  sb t0, 36(s1)
  addi t0, t0, 1
  sw t0, 44(s0)
  addi t0, t0, 1
  sw t0, 12(s2)
  lw a0, 12(s2)
  check_eq a0, 0x107, 11
  lw a0, 44(s0)
  check_eq a0, 0x106, 12
  lbu a0, 36(s1)
  check_eq a0, 0x05, 13
  lhu a0, 40(s0)
  check_eq a0, 0x104, 14
  lw a0, 8(s2)
  check_eq a0, 0x103, 15
  lw a0, 36(s0)
  check_eq a0, 0x102, 16
  lw a0, 32(s1)
  check_eq a0, 0x101, 17
  lw a0, 32(s0)
  check_eq a0, 0x100, 18
  /* a store burst with no loads, then a load of the first store */
  li t0, 0x200
  sw t0, 48(s0)
  sw t0, 52(s0)
  sw t0, 56(s0)
  sw t0, 60(s0)
  sw t0, 48(s1)
  sw t0, 52(s1)
  li t0, 0x201
  sw t0, 48(s0)
  lw a0, 48(s0)
  check_eq a0, 0x201, 19
  lw a0, 52(s1)
  check_eq a0, 0x200, 20

  /* store then AR load and dual load of the same bytes */
  li t0, 0xcafe
  sh t0, 64(s0)
  addi t1, s0, 64
  arwr 0, ARSEL_A, t1
  arlhu a0, 0, AM_IDXI, 0
  check_eq a0, 0xcafe, 21
  li t0, 0xf00d
  sh t0, 66(s0)
  li t2, 0xbeef
  sw t2, 64(s1)
  addi t1, s1, 64
  arwr 1, ARSEL_A, t1
  dld a0, a1, 0, 1
  check_eq a0, 0xf00dcafe, 22
  check_eq a1, 0xbeef, 23
  /* AR store then RV load */
  li t0, 0x3c
  arsb t0, 0, AM_POSTM          /* byte at xbuf + 64 (m0 = 0: the dual load kept a0) */
  lw a0, 64(s0)
  check_eq a0, 0xf00dca3c, 24
  /* loop-carried store/load through both banks */
  li t3, 0
  li t4, 10
  sw zero, 72(s0)
  sw zero, 76(s0)
1:
  lw t5, 72(s0)
  addi t5, t5, 1
  sw t5, 76(s0)
  lw t6, 76(s0)
  add t6, t6, t6
  sw t6, 72(s0)
  addi t4, t4, -1
  bnez t4, 1b
  lw a0, 72(s0)
  check_eq a0, 2046, 25
  OD_PASS

  .data
  .balign 8
xbuf:
  .space 96

  .section .ydata, "aw", @progbits
  .balign 8
ybuf:
  .space 80

  .section .idata, "aw", @progbits
  .balign 8
ibuf:
  .space 16
