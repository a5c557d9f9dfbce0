/* ic_dbg: instruction-cache inspection through the debug APB without a state change
   (+test=dbg +dbg_seq=ic_inspect, od_test_dbg_ic_inspect; doc/icache.rst, Debug). The routine
   (a0 += 7 over one whole cache line) is copied to IC_CODE (set 0) and fetched into way 0
   (allocation mask 01). The subroutine `timed` calls it three times and stops at the WAIT point
   1 before the third call, whose cycles it returns; it runs twice: the sequence halts and
   resumes at the first run's point, and inspects both ways of the set, halted, at the second
   run's. Figure:
     #0  third call after the inspection - third call after a plain halt: 0 (still a hit)
   Then the WAIT point 2: the sequence writes the routine's first word (its own value) through
   the debug memory window and checks that the line is no longer valid.
   The program checks that every call added 7 to a0. */
#include "ic_common.inc"
#include "od_dbg_test.h"

#define CODE IC_CODE
#define CTL_ON (IC_CTL_EN | IC_CTL_PCHK | IC_CTL_ALLOC(1))

  .text
  .globl main
main:
  dbg_expect 3
  ic_copy CODE, ic_r_add, ic_r_add_end
  ic_ctl CTL_ON
  csrw IC_CSR_INVA, zero
  li s0, CODE
  li a0, 0
  IC_RUN 0, s0, s2, s1
  check_eq a0, 21, 2
  ic_idle
  li a0, 0
  jal timed
  mv s3, a1
  check_eq a0, 21, 3
  li a0, 0
  jal timed
  mv s4, a1
  check_eq a0, 21, 4
  IC_DIFF a2, s4, s3
  OD_RESULT a2
  dbg_wait 2
  li a0, 0
  jalr ra, 0(s0)
  check_eq a0, 7, 5
  dbg_tail
  OD_PASS

  /* three timed calls of the routine at s0, the WAIT point 1 before the third; a1 = its
     cycles; keeps the return address in s5 */
timed:
  mv s5, ra
  li t3, 3
1:
  li t0, 1
  bne t3, t0, 2f
  dbg_wait 1
2:
  csrw IC_CSR_CTL, s11
  csrr t0, mcycle
  jalr ra, 0(s0)
  csrr t1, mcycle
  sub a1, t1, t0
  addi t3, t3, -1
  bnez t3, 1b
  jr s5

  IC_ROUTINES
