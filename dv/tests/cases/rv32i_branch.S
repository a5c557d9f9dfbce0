/* rv32i_branch: every conditional branch taken and not taken, forward and backward, on
   signed/unsigned boundary operands, and counted loops (backward taken branches that train the
   predictor, then fall through). A wrong direction ends in a fail code. User-level code. */
#include "od_test.h"
  .text
  .globl main
main:
  li s0, 0x80000000
  li s1, 0x7fffffff
  li s2, -1
  li s3, 1

  /* forward, taken */
  beq s3, s3, 1f
  OD_FAIL(1)
1:
  bne s0, s1, 1f
  OD_FAIL(2)
1:
  blt s0, s1, 1f          /* signed: most negative < most positive */
  OD_FAIL(3)
1:
  bge s1, s0, 1f
  OD_FAIL(4)
1:
  bltu s1, s0, 1f         /* unsigned: 0x7fffffff < 0x80000000 */
  OD_FAIL(5)
1:
  bgeu s2, s0, 1f
  OD_FAIL(6)
1:
  bge s3, s3, 1f          /* equal operands */
  OD_FAIL(7)
1:
  bgeu zero, zero, 1f
  OD_FAIL(8)
1:
  /* forward, not taken */
  beq s0, s1, fail_nt
  bne s3, s3, fail_nt
  blt s1, s0, fail_nt
  bge s0, s1, fail_nt
  bltu s0, s1, fail_nt
  bgeu s1, s0, fail_nt
  blt s3, s3, fail_nt
  bltu s2, s2, fail_nt

  /* backward, taken then not taken: loop of 20 iterations on each branch type */
  li a0, 0
  li a1, 20
2:
  addi a0, a0, 1
  bne a0, a1, 2b
  check_eq a0, 20, 10

  li a0, 0
3:
  addi a0, a0, 1
  blt a0, a1, 3b
  check_eq a0, 20, 11

  li a0, 20
4:
  addi a0, a0, -1
  bge a0, s3, 4b          /* until a0 < 1 */
  check_eq a0, 0, 12

  li a0, 0
5:
  addi a0, a0, 1
  bltu a0, a1, 5b
  check_eq a0, 20, 13

  li a0, 20
6:
  addi a0, a0, -1
  bgeu a0, s3, 6b
  check_eq a0, 0, 14

  li a0, 0
  li a2, 0
7:
  addi a0, a0, 1
  addi a2, a2, 3
  beq a0, a1, 8f          /* forward exit taken once */
  j 7b
8:
  check_eq a2, 60, 15

  /* nested loops: outer 5, inner 7 */
  li a3, 0
  li t0, 5
9:
  li t1, 7
10:
  addi a3, a3, 1
  addi t1, t1, -1
  bnez t1, 10b
  addi t0, t0, -1
  bnez t0, 9b
  check_eq a3, 35, 16

  /* alternating direction: taken on odd iterations only */
  li a0, 0
  li a4, 0
  li a5, 16
11:
  andi t2, a0, 1
  beqz t2, 12f
  addi a4, a4, 1
12:
  addi a0, a0, 1
  bne a0, a5, 11b
  check_eq a4, 8, 17
  OD_PASS
fail_nt:
  OD_FAIL(9)
