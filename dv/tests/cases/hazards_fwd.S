/* hazards_fwd: register dependencies at every distance and from every producer class:
   ALU to ALU at distance 1, 2 and 3 (E1, E2 and W forwarding), load to use at distance 1
   (load-use interlock), 2 and 3, multiply to use, dependencies inside one bundle (the younger
   reads the older's result and must issue in the next cycle), write-after-write inside a
   bundle, store data and address produced by the previous instruction, and branch operands
   forwarded from ALU and load results. User-level code. */
#include "od_test.h"
  .text
  .globl main
main:
  la s0, buf
  .balign 8
  /* ALU -> ALU, distance 1 (in-bundle dependency: must split) */
  li a0, 1
  addi a1, a0, 1
  addi a2, a1, 1
  addi a3, a2, 1
  check_eq a3, 4, 1
  /* distance 2 and 3 with independent instructions between */
  li a0, 10
  li t0, 0
  addi a1, a0, 1          /* distance 2 from a0 */
  li t1, 0
  li t2, 0
  addi a2, a1, 1          /* distance 3 from a1 */
  add a3, a2, a0
  check_eq a3, 22, 2
  /* pairs whose younger reads the older */
  .balign 8
  add t3, a0, a0
  add t4, t3, t3
  add t5, t4, t4
  add t6, t5, t5
  li t0, 160
  bne t6, t0, fail
  /* write-after-write in a pair and across pairs */
  .balign 8
  li a4, 1
  li a4, 2
  addi a4, a4, 1
  check_eq a4, 3, 3

  /* load -> use at distance 1, 2, 3 */
  li t0, 0x55
  sw t0, 0(s0)
  li t0, 0x66
  sw t0, 4(s0)
  lw a0, 0(s0)
  addi a1, a0, 1          /* load-use */
  check_eq a1, 0x56, 4
  lw a0, 4(s0)
  nop
  addi a1, a0, 1          /* distance 2 */
  check_eq a1, 0x67, 5
  lw a0, 0(s0)
  nop
  nop
  addi a1, a0, 2          /* distance 3 */
  check_eq a1, 0x57, 6
  /* load feeding the address of the next load (pointer chase) */
  la t0, chain
  lw t0, 0(t0)
  lw t0, 0(t0)
  lw a0, 0(t0)
  check_eq a0, 0x77, 7
  /* load feeding a store's data and a store's address */
  lw a0, 0(s0)
  sw a0, 8(s0)
  addi t1, s0, 12
  sw t1, 0(t1)
  lw a1, 8(s0)
  lw a2, 12(s0)
  check_eq a1, 0x55, 8
  sub a2, a2, t1
  check_eq a2, 0, 9
  /* load-use into a branch */
  lw a0, 4(s0)
  li t0, 0x66
  bne a0, t0, fail
  lw a0, 4(s0)
  beq a0, zero, fail
  /* ALU result into a branch in the same bundle (must split) */
  addi a1, zero, 5
  beq a1, zero, fail

  /* multiply -> use at distance 1, 2, 3 */
  li t0, 6
  li t1, 7
  mul a0, t0, t1
  addi a1, a0, 1
  check_eq a1, 43, 10
  mul a0, t0, t0
  nop
  addi a1, a0, 1
  check_eq a1, 37, 11
  mul a0, t1, t1
  nop
  nop
  add a1, a0, a0
  check_eq a1, 98, 12
  /* mul -> mul chain and mul -> store data */
  mul a2, t0, t1
  mul a3, a2, t1
  sw a3, 16(s0)
  lw a4, 16(s0)
  check_eq a4, 294, 13
  /* two loads back to back to the same register, then use */
  lw a0, 0(s0)
  lw a0, 4(s0)
  check_eq a0, 0x66, 14
  /* loop-carried dependency through memory */
  li a0, 0
  li a5, 8
  sw zero, 20(s0)
1:
  lw a1, 20(s0)
  addi a1, a1, 3
  sw a1, 20(s0)
  addi a5, a5, -1
  bnez a5, 1b
  lw a0, 20(s0)
  check_eq a0, 24, 15
  OD_PASS
fail:
  OD_FAIL(99)

  .data
  .balign 8
buf:
  .space 32
chain:
  .word chain1
chain1:
  .word chain2
chain2:
  .word 0x77
