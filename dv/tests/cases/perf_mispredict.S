/* perf_mispredict: the mispredict penalty (target: exactly three cycles, doc/architecture.rst).
   Static prediction (odcfg[0] = 1): forward branches are predicted not taken. Block M: 16 fetch
   lines [nop | beq x0, x0], each branch taken over one padding line to the next (a forward
   taken branch: mispredicted every time); block R: 16 consecutive lines [nop | bne x0, x0]
   (never taken, predicted correctly, costing nothing). Both execute the same number of
   instructions in the same pairs and every target is 8-byte aligned, so the difference is the
   penalty alone.
   result #0 = 100 * (M - R) / 16, result #1 = mispredicted-branch events counted by
   mhpmcounter6 over block M (16 expected). Measured on npu-control. */
#include "od_test.h"

/* 32-bit encodings only: the fetch-line layout below is exact */
  .option norvc

#define NCOPY 16

.macro blk_mis
  .rept NCOPY
  .balign 8
  nop
  beq zero, zero, 1f
  nop                     /* padding line, never executed */
  nop
  .balign 8
1:
  .endr
.endm
.macro blk_ref
  .rept NCOPY
  .balign 8
  nop
  bne zero, zero, 1f
1:
  .endr
.endm

/* a run of independent ALU pairs after each block: the redirect of the block's last branch is
   then paid inside the measured window and not hidden by the drain before the CSR read */
.macro tail
  .balign 8
  .rept 4
  addi a3, a3, 1
  addi a4, a4, 1
  .endr
.endm

.macro measure blk, out, events
  li s0, 2
  .balign 8
90:
  csrr t3, mhpmcounter6
  csrr t0, mcycle
  \blk
  tail
  csrr t1, mcycle
  csrr t4, mhpmcounter6
  addi s0, s0, -1
  bnez s0, 90b
  sub \out, t1, t0
  sub \events, t4, t3
.endm

  .text
  .globl main
main:
  csrwi CSR_ODCFG, 1
  measure blk_ref, s1, s3
  measure blk_mis, s2, s4
  csrwi CSR_ODCFG, 0
  sub a0, s2, s1
  li t2, 100
  mul a0, a0, t2
  li t2, NCOPY
  div a0, a0, t2
  OD_RESULT a0
  OD_RESULT s4
  OD_PASS
