/* cov_btb_stale: a BTB entry left stale by code that changed (doc/fetch.rst, Prediction update:
   CF_NONE with mispredict invalidates the BTB entry of that line). A function whose first
   instruction is an always-taken branch runs until the BTB predicts it; the program then
   overwrites the branch with an ADDI through a data store to the ITCM (allowed, doc/isa.rst),
   executes FENCE.I and calls the function again: the stale entry still predicts a taken branch
   at that position, the ADDI resolves as not a branch, and the entry is invalidated. Checks the
   function's result before (the branch skips an ADDI) and after the patch (all three ADDIs
   run), twice after the patch (the second call runs without the stale entry), and once more
   with the branch written back. */
#include "od_test.h"

#define ADDI_A0_A0_10 0x00a50513  /* addi a0, a0, 10 */

  .text
  .globl main
main:
  OD_DSP_INIT
  /* train: the branch is taken every call */
  li s1, 8
  li a0, 0
1:
  call patched
  addi s1, s1, -1
  bnez s1, 1b
  check_eq a0, 8, 10
  /* replace the branch by an ADDI */
  la t0, patched
  lw s2, 0(t0)
  li t1, ADDI_A0_A0_10
  sw t1, 0(t0)
  fence.i
  li a0, 0
  call patched
  check_eq a0, 111, 20
  li a0, 0
  call patched
  check_eq a0, 111, 21
  /* the branch written back: taken again */
  la t0, patched
  sw s2, 0(t0)
  fence.i
  li a0, 0
  call patched
  call patched
  check_eq a0, 2, 30
  OD_PASS
fail:
  OD_FAIL(1)

/* a0 += 1 while its first word is the branch; a0 += 111 once the branch is an ADDI */
  .option push
  .option norvc
  .balign 8
patched:
  beq zero, zero, 2f
  addi a0, a0, 100
2:
  addi a0, a0, 1
  ret
  .option pop
