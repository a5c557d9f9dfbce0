/* mut_btb_taken: cost of a correctly predicted taken branch in the smallest BTB (sensor-hub, 8
   entries). doc/fetch.rst (Branch prediction): a predicted-taken branch found by the BTB lookup
   in F1 loses no fetch cycle, at most one bubble in D; the rule does not depend on the
   configuration. Block T: 4 fetch lines, each [addi | beq x0, x0] jumping over one padding line
   to the next; block R: 4 lines of two independent ALU instructions, without branches and
   without the padding lines.
   The BTB is indexed by the fetch-line address (bits [5:3] with 8 entries): every block starts
   one line after a 64-byte boundary, so the branch lines sit at odd indices 1, 3, 5 and 7 and
   the loop branch of the measurement at index 6 (no entry is shared). Each block runs four
   times (the first passes train the BTB and the bimodal counters); the last pass is measured
   with mcycle. result #0 = 100 * (T - R) / 4 rounded up (hundredths of a cycle per taken
   branch), the same for JAL in result #1; the limit is one bubble (100). */
#include "od_test.h"

/* 32-bit encodings only: the fetch-line layout below is exact */
  .option norvc

#define NCOPY 4

.macro blk_beq
  .rept NCOPY
  addi a1, a1, 1
  beq zero, zero, 1f
  nop
  nop
1:
  .endr
.endm
.macro blk_jal
  .rept NCOPY
  addi a1, a1, 1
  jal zero, 1f
  nop
  nop
1:
  .endr
.endm
.macro blk_ref
  .rept NCOPY
  addi a1, a1, 1
  addi a2, a2, 1
  .endr
.endm

/* a run of independent ALU pairs after each block: the redirect of the block's last branch is
   paid inside the measured window (four lines, indices 1 to 4 after the block) */
.macro tail
  .rept 4
  addi a3, a3, 1
  addi a4, a4, 1
  .endr
.endm

/* run \blk four times, leave the cycles of the last pass in \out. Line 0 of the 64-byte block:
   the mcycle read and a nop; lines 1 to 8: a branch block; lines 9 to 12: the tail; line 13:
   the mcycle read and the count; line 14: the loop branch (BTB index 6). */
.macro measure blk, out
  li s0, 4
  .balign 64
90:
  csrr t0, mcycle
  nop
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
