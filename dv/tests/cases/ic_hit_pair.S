/* ic_hit_pair: cached targets at the last halfword of a fetch line (doc/icache.rst, Summary: a
   request at the last halfword of a fetch line reads the line pair in one cycle, so the
   0-bubble predicted-taken branch and the 3-cycle mispredict hold on hits). A loop whose body
   starts with a 32-bit instruction at offset 6 of a fetch line (its back edge a predicted-taken
   branch to it, its exit a mispredict) runs 8 iterations per call, cached from AXI space and,
   as the reference, from the ITCM. Figures (IC_RUN, third call):
     #0  cached pass - ITCM pass: 0
     #1  a later cached pass - the cached pass: 0
   The program checks that both runs compute the same values. */
#include "ic_common.inc"

#define CODE IC_CODE

  .text
  .globl main
main:
  /* the copy at the template's offset modulo 4 KB: the same predictor-table entries */
  la t0, r_pair
  li t1, 0xFFF
  and t0, t0, t1
  li s0, CODE
  add s0, s0, t0
  ic_copy_to s0, r_pair, r_pair_end
  ic_ctl IC_CTL_RESET | IC_CTL_EN
  li a0, 0
  li a3, 0
  IC_RUN 0, s0, s2, s1
  mv s5, a3
  la s3, r_pair
  li a0, 0
  li a3, 0
  IC_RUN 0, s3, s6, s4
  bne a3, s5, fail_val
  IC_RUN 0, s0, s6, s7
  IC_DIFF a4, s1, s4
  OD_RESULT a4
  IC_DIFF a4, s7, s1
  OD_RESULT a4
  OD_PASS
fail_val:
  OD_FAIL(2)

  /* the loop body starts at r_pair + 14: offset 6 of its fetch line, a 32-bit instruction
     whose upper half is in the next fetch line */
  .option push
  .option norvc
  .balign 32
r_pair:
  li a1, 8
  j 1f
  .2byte 0x0001
  .2byte 0x0001
  .2byte 0x0001
1:
  addi a0, a0, 3
  add a3, a3, a0
  xor a3, a3, a1
  addi a1, a1, -1
  bnez a1, 1b
  ret
  .balign 32
r_pair_end:
  .option pop
