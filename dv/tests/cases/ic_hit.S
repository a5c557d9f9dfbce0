/* ic_hit: hits of cached code after the first pass of a loop (doc/icache.rst, Summary: a hit has
   the ITCM's timing, one 64-bit line per cycle). A loop of 22 instructions over three cache
   lines runs 8 iterations per call, from AXI space with the cache enabled and, as the
   reference, from the ITCM (the same code). Figures (each the third of three calls, IC_RUN):
     #0  cached pass - ITCM pass: 0
     #1  a later cached pass - the cached pass: 0
     #2  first (cold) pass - cached pass: at least 4 (a miss costs L + 3, L >= 1 in this bench)
   The program checks that the cached and the ITCM runs compute the same values. */
#include "ic_common.inc"

#define CODE IC_CODE

  .text
  .globl main
main:
  /* the copy at the template's offset modulo 4 KB: the same predictor-table entries */
  la t0, r_loop
  li t1, 0xFFF
  and t0, t0, t1
  li s0, CODE
  add s0, s0, t0
  ic_copy_to s0, r_loop, r_loop_end
  ic_ctl IC_CTL_RESET | IC_CTL_EN
  li a0, 0
  li a2, 0
  li a3, 0
  IC_RUN 0, s0, s2, s1
  mv s5, a3
  /* the same code in the ITCM */
  la s3, r_loop
  li a0, 0
  li a2, 0
  li a3, 0
  IC_RUN 0, s3, s6, s4
  bne a3, s5, fail_val
  IC_RUN 0, s0, s6, s7
  IC_DIFF a4, s1, s4
  OD_RESULT a4
  IC_DIFF a4, s7, s1
  OD_RESULT a4
  IC_DIFF a4, s2, s1
  OD_RESULT a4
  OD_PASS
fail_val:
  OD_FAIL(2)

  /* the routine: a0, a2, a3 accumulate; a1 counts */
  .option push
  .option norvc
  .balign 32
r_loop:
  li a1, 8
1:
  addi a0, a0, 3
  xor a2, a2, a0
  add a3, a3, a2
  slli a4, a0, 2
  add a3, a3, a4
  srli a5, a3, 3
  xor a2, a2, a5
  addi a0, a0, 1
  add a3, a3, a0
  sub a4, a3, a2
  or a5, a4, a0
  add a3, a3, a5
  andi a4, a2, 0x55
  add a0, a0, a4
  xor a3, a3, a0
  slli a5, a2, 1
  add a2, a2, a5
  addi a2, a2, 7
  add a3, a3, a2
  addi a1, a1, -1
  bnez a1, 1b
  ret
  .balign 32
r_loop_end:
  .option pop
