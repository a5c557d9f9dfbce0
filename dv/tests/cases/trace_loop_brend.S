/* trace_loop_brend: conditional branches as the last instruction of an active hardware-loop
   body, traced into the port (+trc_en). doc/isa.rst, Loop semantics: a not-taken branch there
   commits as the body's last instruction, so the loop takes its back edge and the count
   decrements; a taken one leaves the count unchanged and goes to its target. doc/trace.rst,
   BMAP and Decoder algorithm: the branch's outcome bit is 1 for taken (the decoder goes to the
   target, the count unchanged) and 0 for not taken (the next instruction, then the loop rule).
   The trace checker rebuilds every PC from the packets and compares it with the retire stream.
   1: LPSETUPI count 6, the body ends with BEQ a0, a1 to the loop end (the next instruction),
      taken in pass 5 only: 5 passes, the count stays at 2.
   2: LPSETUPI count 4, the body ends with BLT to the loop start, taken in passes 1 and 2: the
      taken passes keep the count, 6 passes in all, the count ends at 0.
   3: loop 1, count 5, the body ends with C.BNEZ to the loop end, taken in pass 3 only: the
      count stays at 3.
   4: loop 0, count 4, the body ends with BRF (Z of its register clear) to the loop end, taken
      in pass 2 only: the count stays at 3.
   5: loop 1 count 3 around loop 0 count 3, the inner body ends with a BEQ that is never
      taken: 9 inner passes.
   Failure codes: the number of the failing check. */
#include "od_test.h"

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT

  /* 1 */
  li a0, 0
  li a1, 5
  li s2, 0
  lpsetupi 0, 6, 1f
  addi a0, a0, 1
  addi s2, s2, 1
  nop
  beq a0, a1, 1f
1:
  check_eq s2, 5, 1
  csrr t0, CSR_LP0COUNT
  check_eq t0, 2, 2
  csrw CSR_LP0COUNT, zero

  /* 2 */
  li a0, 0
  li a3, 3
  li s2, 0
  lpsetupi 0, 4, 1f
2:
  addi a0, a0, 1
  addi s2, s2, 1
  blt a0, a3, 2b
1:
  check_eq s2, 6, 3
  csrr t0, CSR_LP0COUNT
  check_eq t0, 0, 4

  /* 3 */
  li a0, 0
  li s2, 0
  lpsetupi 1, 5, 1f
  addi a0, a0, 1
  addi s2, s2, 1
  xori a4, a0, 3
  seqz a4, a4
  c.bnez a4, 1f
1:
  check_eq s2, 3, 5
  csrr t0, CSR_LP1COUNT
  check_eq t0, 3, 6
  csrw CSR_LP1COUNT, zero

  /* 4 */
  li a0, 0
  li s2, 0
  lpsetupi 0, 4, 1f
  addi a0, a0, 1
  addi s2, s2, 1
  xori a4, a0, 2
  seqz a4, a4
  brf a4, 1f, PRED_NZ
1:
  check_eq s2, 2, 7
  csrr t0, CSR_LP0COUNT
  check_eq t0, 3, 8
  csrw CSR_LP0COUNT, zero

  /* 5 */
  li a0, 0
  li a1, -1
  li s2, 0
  li s3, 0
  lpsetupi 1, 3, 2f
  lpsetupi 0, 3, 1f
  addi a0, a0, 1
  addi s2, s2, 1
  beq a0, a1, 1f
1:
  addi s3, s3, 1
2:
  check_eq s2, 9, 9
  check_eq s3, 3, 10
  csrr t0, CSR_LP0COUNT
  check_eq t0, 0, 11
  csrr t0, CSR_LP1COUNT
  check_eq t0, 0, 12
  OD_PASS
