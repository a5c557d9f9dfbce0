/* loop_fir_circ: the requirements' 64-tap Q15 FIR over 256 outputs with its delay line as a
   modulo buffer in X DTCM (fir_circ_kernel.inc: base 2 mod 8, length 140 bytes; one new sample
   per output, the window advancing one halfword per output, so the packed dual loads run at
   both alignments and wrap inside the access; doc/isa.rst, 32-bit loads in the DTCMs),
   coefficients in Y DTCM, a zero-overhead inner loop of three bundles (one dual load and one
   MACD each) as in loop_fir. The outputs are checked one by one against the same filter in
   plain RV32IM (circ_ref, no extension instruction), and their checksum against the
   reference's.
   Each run starts with a freshly filled delay line and an invalidated loop buffer. The filter
   runs with s0 = 1 (16 taps, outputs discarded), with s0 = 9 over the first 4 outputs only, and
   with s0 = 9 over all 256 outputs (64 taps, checked). Between the first and the last run the
   difference is 256 outputs x 8 passes of the inner body (3 dual loads and 3 MACDs, 6 MACs), so
     result #0 = 100 * (instructions(9) - instructions(1)) / (cycles(9) - cycles(1)): the inner
                 loop's instructions per cycle in hundredths (target >= 190);
     result #1 = 100 * (256 * 8 * 6) / (cycles(9) - cycles(1)): MACs per cycle of the inner loop
                 in hundredths (target 200: two MACs per cycle);
     result #2 = ITCM line reads of the 64-tap filter after the first pass of the output loop,
                 minus the same for the 4-output run (the reads of the loop exit): target 0;
     result #3 = 100 * cycles(9) / (256 * 64), rounded up: the whole filter per tap, with the
                 per-output overhead (informative);
     result #4 = cycles of the whole 64-tap filter (informative);
     result #5 = loop-buffer hits of the 64-tap filter (informative);
     result #6 = ITCM line reads of the 64-tap filter after the first output pass, with those of
                 the loop exit (informative);
     result #7 = checksum of the 256 outputs (informative; checked against the reference).
   Measured on npu-control (the sensor-hub loop buffer of 8 lines does not hold the filter). */
#include "od_test.h"

/* 32-bit encodings only: the fetch-line layout of the kernel is exact */
  .option norvc

#include "fir_circ_kernel.inc"

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  jal ra, circ_init
  li s0, 1
  li s1, CIRC_OUT
  jal ra, run_circ
  mv s2, t3
  mv s3, t4
  li s0, 9
  li s1, 4
  jal ra, run_circ
  mv s10, t5
  li s0, 9
  li s1, CIRC_OUT
  jal ra, run_circ
  mv s4, t3
  mv s5, t4
  sub s10, t5, s10
  mv s6, a6
  mv s7, t5
  /* the 64-tap outputs against the plain RV32IM filter */
  jal ra, circ_ref
  check_eq a0, 0, 1
  bne a1, a2, fail
  mv s11, a2
  /* #0: inner-loop instructions per cycle */
  sub t0, s5, s3
  li t1, 100
  mul t0, t0, t1
  sub t1, s4, s2
  divu t0, t0, t1
  OD_RESULT t0
  /* #1: inner-loop MACs per cycle */
  li t0, 100 * CIRC_OUT * 8 * 6
  sub t1, s4, s2
  divu t0, t0, t1
  OD_RESULT t0
  /* #2: ITCM reads after the first output pass */
  OD_RESULT s10
  /* #3: whole filter cycles per tap, rounded up */
  li t1, 100
  mul t0, s4, t1
  li t1, CIRC_OUT * CIRC_TAPS
  add t0, t0, t1
  addi t0, t0, -1
  divu t0, t0, t1
  OD_RESULT t0
  /* #4 .. #7 */
  OD_RESULT s4
  OD_RESULT s6
  OD_RESULT s7
  OD_RESULT s11
  OD_PASS
fail:
  OD_FAIL(2)
