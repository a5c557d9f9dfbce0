/* axi_ldst: sub-word loads and stores to AXI space through the BIU, store/load overlap,
 * stores to AXI and X DTCM interleaved, FENCE, and FENCE.I then a call into code written to
 * AXI space. Expected values are worked by hand; the scoreboard checks every access against
 * the reference model. */
#include "od_test.h"
  .text
  .globl main
main:
  OD_DSP_INIT
  li s0, 0x80000000
  la s1, xbuf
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
  lh a0, 2(s0)
  check_eq a0, 0x1234, 5
  /* store burst to AXI and X DTCM interleaved, then loads in reverse */
  li t0, 0x100
  sw t0, 16(s0)
  addi t0, t0, 1
  sw t0, 0(s1)
  addi t0, t0, 1
  sw t0, 20(s0)
  addi t0, t0, 1
  sw t0, 24(s0)
  addi t0, t0, 1
  sw t0, 4(s1)
  addi t0, t0, 1
  sw t0, 28(s0)
  addi t0, t0, 1
  sw t0, 32(s0)
  addi t0, t0, 1
  sw t0, 36(s0)
  lw a0, 36(s0)
  check_eq a0, 0x107, 6
  lw a0, 32(s0)
  check_eq a0, 0x106, 7
  lw a0, 28(s0)
  check_eq a0, 0x105, 8
  lw a0, 4(s1)
  check_eq a0, 0x104, 9
  lw a0, 24(s0)
  check_eq a0, 0x103, 10
  lw a0, 20(s0)
  check_eq a0, 0x102, 11
  lw a0, 0(s1)
  check_eq a0, 0x101, 12
  lw a0, 16(s0)
  check_eq a0, 0x100, 13
  /* load-use of an AXI load */
  lw a0, 16(s0)
  addi a0, a0, 2
  check_eq a0, 0x102, 14
  /* a load of another address while stores are in flight */
  li t0, 0x55
  sw t0, 64(s0)
  sw t0, 68(s0)
  lw a0, 16(s0)
  check_eq a0, 0x100, 15
  fence
  lw a0, 68(s0)
  check_eq a0, 0x55, 16
  /* code in AXI space: addi a0, a0, 7; ret */
  li t0, 0x00750513
  sw t0, 256(s0)
  li t0, 0x00008067
  sw t0, 260(s0)
  fence.i
  li a0, 35
  addi t1, s0, 256
  jalr t1
  check_eq a0, 42, 17
  OD_PASS

  .data
  .balign 8
xbuf:
  .space 64
