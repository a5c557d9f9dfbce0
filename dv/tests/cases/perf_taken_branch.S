/* perf_taken_branch: cost of a correctly predicted taken branch (target: at most one bubble,
   doc/architecture.rst control flow). Dynamic prediction. Block T: 8 fetch lines, each
   [addi | beq x0, x0] jumping over one padding line to the next; block R: the same 8 lines of
   two independent ALU instructions without branches. Both blocks run four times (the first
   passes train the BTB and the bimodal counters); the last pass is measured with mcycle.
   result #0 = 100 * (T - R) / 8 rounded up (hundredths of a cycle per taken branch), the same
   for JAL in result #1. Measured on npu-control. */
#include "od_test.h"

/* 32-bit encodings only: the fetch-line layout below is exact */
  .option norvc

#define NCOPY 8

.macro blk_beq
  .rept NCOPY
  .balign 8
  addi a1, a1, 1
  beq zero, zero, 1f
  nop
  nop
  .balign 8
1:
  .endr
.endm
.macro blk_jal
  .rept NCOPY
  .balign 8
  addi a1, a1, 1
  jal zero, 1f
  nop
  nop
  .balign 8
1:
  .endr
.endm
.macro blk_ref
  .rept NCOPY
  .balign 8
  addi a1, a1, 1
  addi a2, a2, 1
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

/* run \blk four times, leave the cycles of the last pass in \out */
.macro measure blk, out
  li s0, 4
  .balign 8
90:
  csrr t0, mcycle
  \blk
  tail
  csrr t1, mcycle
  addi s0, s0, -1
  bnez s0, 90b
  sub \out, t1, t0
.endm

/* \out = ceil(100 * (\t - \r) / NCOPY) */
.macro figure t, r, out
  sub \out, \t, \r
  li t2, 100
  mul \out, \out, t2
  addi \out, \out, NCOPY - 1
  li t2, NCOPY
  div \out, \out, t2
.endm

  .text
  .globl main
main:
  csrwi CSR_ODCFG, 0
  measure blk_ref, s1
  measure blk_beq, s2
  measure blk_jal, s3
  figure s2, s1, a0
  OD_RESULT a0
  figure s3, s1, a0
  OD_RESULT a0
  OD_PASS
