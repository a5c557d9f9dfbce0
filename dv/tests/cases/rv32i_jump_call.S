/* rv32i_jump_call: JAL and JALR with every link register form, calls and returns through x1
   and x5, a call chain six deep (deeper than the return stack in both configurations, so the
   predictor overflows and underflows), a return to an address that was never pushed, an
   indirect jump through a table, and JALR with an odd target (bit 0 cleared). User-level. */
#include "od_test.h"
  .text
  .globl main
main:
  mv s11, ra

  /* jal with and without link */
  jal t0, 1f
2:
  OD_FAIL(1)
1:
  la t1, 2b
  bne t0, t1, fail_link
  j 3f
  OD_FAIL(2)
3:
  /* jalr with offset, link to x5 */
  la t1, 4f - 8
  jalr t0, 8(t1)
5:
  OD_FAIL(3)
4:
  la t1, 5b
  bne t0, t1, fail_link
  /* jalr with rd = rs1 */
  la t2, 6f
  jalr t2, 0(t2)
7:
  OD_FAIL(4)
6:
  la t1, 7b
  bne t2, t1, fail_link
  /* odd target: bit 0 is cleared */
  la t1, 8f
  addi t1, t1, 1
  jalr zero, 0(t1)
  OD_FAIL(5)
8:
  /* six-deep call chain */
  li s0, 0
  call f1
  check_eq s0, 0x654321, 6
  /* again, so that the return stack is already full of older entries */
  li s0, 0
  call f1
  check_eq s0, 0x654321, 7
  /* calls through x5 (alternate link register) */
  li a0, 3
  jal t0, g_alt
  check_eq a0, 6, 8
  /* return to an address that was never pushed: the callee swaps its return address */
  call h_swap
  OD_FAIL(9)
swapped_return:
  /* indirect jump through a table */
  li s1, 0
  li s2, 0
9:
  la t1, jtab
  slli t2, s2, 2
  add t1, t1, t2
  lw t1, 0(t1)
  jalr ra, 0(t1)
  addi s2, s2, 1
  li t3, 4
  bne s2, t3, 9b
  check_eq s1, 0x511, 10
  /* a call whose return is predicted by a stack that the previous chain left empty */
  call leaf
  call leaf
  check_eq s0, 0x654323, 11
  mv ra, s11
  li a0, 0
  ret
fail_link:
  OD_FAIL(20)

f1:
  addi sp, sp, -16
  sw ra, 12(sp)
  slli s0, s0, 4
  ori s0, s0, 6
  call f2
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
f2:
  addi sp, sp, -16
  sw ra, 12(sp)
  slli s0, s0, 4
  ori s0, s0, 5
  call f3
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
f3:
  addi sp, sp, -16
  sw ra, 12(sp)
  slli s0, s0, 4
  ori s0, s0, 4
  call f4
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
f4:
  addi sp, sp, -16
  sw ra, 12(sp)
  slli s0, s0, 4
  ori s0, s0, 3
  call f5
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
f5:
  addi sp, sp, -16
  sw ra, 12(sp)
  slli s0, s0, 4
  ori s0, s0, 2
  call f6
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
f6:
  slli s0, s0, 4
  ori s0, s0, 1
  ret

g_alt:
  add a0, a0, a0
  jr t0

h_swap:
  la ra, swapped_return
  ret

leaf:
  addi s0, s0, 1
  ret

t0_case:
  ori s1, s1, 0x1
  ret
t1_case:
  ori s1, s1, 0x10
  ret
t2_case:
  ori s1, s1, 0x100
  ret
t3_case:
  ori s1, s1, 0x400
  ret

  .section .rodata
  .balign 4
jtab:
  .word t0_case, t1_case, t2_case, t3_case
