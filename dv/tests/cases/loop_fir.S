/* loop_fir: 64-tap Q15 FIR over 256 output samples in DTCM with a zero-overhead inner loop
   (the requirements' FIR target, doc/hwloop.rst, doc/loop_buffer.rst). Samples in X DTCM
   (xs0, and xs1 = the same samples shifted by one for the odd outputs, so that every dual load
   is word aligned), coefficients in Y DTCM, outputs to Y DTCM; the data and the expected
   checksum are those of dsp_mac_perf (same arithmetic: even taps into acc0, odd taps into acc1,
   acc0 + acc1 rounded to Q15 with SRARI 15 and clipped with CLIPI 15).
   Kernel (fir_kernel.inc): hardware loop 1 once per output around hardware loop 0, the
   inner loop over a body of six bundles (one dual load in slot 0 and one MACD in slot 1 each,
   software-pipelined with the registers loaded two bundles earlier, three register pairs in
   rotation), count = s0 passes; three dual loads, the MULD that starts the sums and three
   bundles before it, two bundles and two MACDs after it; the extraction of each output runs in
   the free slots of the next output's first and last bundles. With s0 = 4 the block is 32
   dual loads and 32 MACDs: 64 taps. The inner body starts on a fetch line, so each pass is six
   fetch lines for six bundles.
   Each run starts with an invalidated loop buffer. The filter runs with s0 = 1 (28 taps,
   outputs discarded), with s0 = 4 over the first 4 outputs only, and with s0 = 4 over all 256
   outputs (64 taps, checked). Between the first and the last run the difference is 256
   outputs x 3 passes of the inner body (12 instructions), so
     result #0 = 100 * (instructions(4) - instructions(1)) / (cycles(4) - cycles(1)): the inner
                 loop's instructions per cycle in hundredths (target >= 190);
     result #1 = cycles of the whole 64-tap filter (informative);
     result #2 = ITCM line reads of the 64-tap filter over 256 outputs minus those of the same
                 filter over 4 outputs: the reads of outputs 5 to 256 (target 0: the loop
                 buffer holds the output loop and the inner loop). The subtraction removes the
                 reads of the first pass and the lines that fetch reads beyond the loop when it
                 exits;
     result #3 = 100 * cycles(4) / (256 * 64), rounded up: the whole filter per tap, from the
                 output-loop setup to the store of the last output (target <= 65);
     result #4 = loop-buffer hits of the 64-tap filter (informative);
     result #5 = ITCM line reads of the whole 64-tap filter over 256 outputs (informative).
   Measured on npu-control (the sensor-hub buffer of 8 lines does not hold the filter). */
#include "od_test.h"

/* 32-bit encodings only: the fetch-line layout below is exact */
  .option norvc

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  li s0, 1
  li s1, 256 / 2
  jal ra, run_fir
  mv s2, t3
  mv s3, t4
  li s0, 4
  li s1, 2
  jal ra, run_fir
  mv s10, t5
  li s0, 4
  li s1, 256 / 2
  jal ra, run_fir
  mv s4, t3
  mv s5, t4
  sub s10, t5, s10
  mv s0, a6
  mv s1, t5
  /* outputs of the 64-tap pass */
  la t0, yout
  li t1, 256
  li t2, 0
1:
  lh t3, 0(t0)
  add t2, t2, t3
  addi t0, t0, 2
  addi t1, t1, -1
  bnez t1, 1b
  check_eq t2, 0x00015111, 1
  /* #0: inner-loop instructions per cycle */
  sub t0, s5, s3
  li t1, 100
  mul t0, t0, t1
  sub t1, s4, s2
  divu t0, t0, t1
  OD_RESULT t0
  /* #1: cycles of the 64-tap filter */
  OD_RESULT s4
  /* #2: ITCM reads of outputs 5 to 256 */
  OD_RESULT s10
  /* #3: whole filter cycles per tap, rounded up */
  li t1, 100
  mul t0, s4, t1
  li t1, 256 * 64
  add t0, t0, t1
  addi t0, t0, -1
  divu t0, t0, t1
  OD_RESULT t0
  /* #4: loop-buffer hits */
  OD_RESULT s0
  /* #5: ITCM reads of the whole filter */
  OD_RESULT s1
  OD_PASS

#include "fir_kernel.inc"
