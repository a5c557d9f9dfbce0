/* cfir: a 32-tap complex FIR over 128 complex Q15 samples with one complex MAC per bundle
   (the architecture's next-release complex MAC: back-to-back complex MACs on one pair every
   cycle with accumulator forwarding, paired with a dual X/Y load, so that a complex FIR inner
   loop runs one complex MAC per cycle at >= 1.9 IPC; doc/isa.rst, Complex MAC). Samples in X
   DTCM (31 zero words of history, then the 128 samples, real part low), coefficients in Y DTCM
   in reverse order, outputs to Y DTCM: y[n] = sum_k h[k] x[n - k], summed in Q31 on a0/a1
   (CMUL.f for the first tap, CMAC.f for the others) and extracted with EXTRP sh 16, round half
   up, 16-bit saturation (the data include the fractional -1 x -1 product).
   Kernel (run_cfir): hardware loop 1 once per output around hardware loop 0, the inner loop
   over a body of eight bundles (one dual load in slot 0 and one CMAC.f in slot 1 each,
   software-pipelined with four register pairs loaded two bundles before their CMAC), count
   s0 passes; eight dual loads and six complex MACs before it, two complex MACs after it. With
   s0 = 3 an output is 32 dual loads and 32 complex MACs: 32 taps. AR0 walks the samples
   (restarted at x + 4n for output n), AR1 the coefficients as a modulo buffer of the filter's
   length (back at the first coefficient after each output without an instruction), AR3 the
   outputs. The EXTRP of an output runs in the free slot of the next output's first bundle (it
   reads a0/a1 before the CMUL.f that starts the next sum), its store in the tail; the first
   pass stores the previous run's sum into cfir_guard, the last output is extracted after the
   loop. The inner body starts on a fetch line; the output loop is 37 instructions.
   Each run starts with an invalidated loop buffer. The filter runs with s0 = 1 (16 taps) over
   128 outputs, with s0 = 3 over 4 outputs, and with s0 = 3 over 128 outputs (checked).
   Between the first and the last run the difference is 128 outputs x 2 passes of the body
   (16 complex MACs, 32 instructions each), so
     result #0 = 100 * (instructions(3) - instructions(1)) / (cycles(3) - cycles(1)): the inner
                 loop's instructions per cycle in hundredths (limit >= 190);
     result #1 = 100 * 2048 / (cycles(3) - cycles(1)): complex MACs per cycle of the inner loop
                 in hundredths (one complex MAC per bundle at >= 1.9 IPC: limit >= 95);
     result #2 = ITCM line reads of the filter over 128 outputs minus those of the same filter
                 over 4 outputs: the reads of outputs 5 to 128 (limit 0: the loop buffer holds
                 both loops after the first pass);
     result #3 = cycles of the whole 32-tap filter over 128 outputs (informative);
     result #4 = loop-buffer hits of that run (informative);
     result #5 = its ITCM line reads (informative).
   The sum of the 128 packed outputs is checked against cfir_data.inc (an exact computation of
   the page's formulas); the scoreboard checks every retired instruction and store against the
   reference model. Measured on npu-control. */
#include "od_test.h"
#include "cfir_data.inc"

/* 32-bit encodings only: the fetch-line layout below is exact */
  .option norvc

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  li s0, 1
  li s1, 128
  jal ra, run_cfir
  mv s2, t3
  mv s3, t4
  li s0, 3
  li s1, 4
  jal ra, run_cfir
  mv s10, t5
  li s0, 3
  li s1, 128
  jal ra, run_cfir
  mv s4, t3
  mv s5, t4
  sub s10, t5, s10
  mv s8, s7
  mv s9, t5
  /* the outputs of the 32-tap run */
  la t0, cy
  li t1, 128
  li t2, 0
1:
  lw t3, 0(t0)
  add t2, t2, t3
  addi t0, t0, 4
  addi t1, t1, -1
  bnez t1, 1b
  check_eq t2, CFIR_SUM, 1
  /* #0: inner-loop instructions per cycle */
  sub t1, s4, s2
  sub t0, s5, s3
  li t2, 100
  mul t0, t0, t2
  divu t0, t0, t1
  OD_RESULT t0
  /* #1: complex MACs per cycle of the inner loop */
  li t0, 100 * 2048
  divu t0, t0, t1
  OD_RESULT t0
  /* #2: ITCM reads of outputs 5 to 128; #3: cycles; #4: loop-buffer hits; #5: ITCM reads */
  OD_RESULT s10
  OD_RESULT s4
  OD_RESULT s8
  OD_RESULT s9
  OD_PASS

/* run_cfir: s1 outputs of 8 + 8 x s0 taps. t3 = cycles, t4 = retired instructions, t5 = ITCM
   line reads, s7 = loop-buffer hits, from the output-loop setup to the store of the last
   output. */
run_cfir:
  mv s11, ra
  la s6, cx
  li t0, 4
  arwr 0, ARSEL_M, t0
  arwr 1, ARSEL_M, t0
  arwr 3, ARSEL_M, t0
  la t0, ch
  arwr 1, ARSEL_A, t0
  arwr 1, ARSEL_B, t0
  /* coefficient buffer length: 4 x (8 + 8 x s0) bytes */
  slli t0, s0, 5
  addi t0, t0, 32
  arwr 1, ARSEL_L, t0
  la t0, cy - 4
  arwr 3, ARSEL_A, t0
  lbctl LB_INVAL
  .balign 8
  csrr s7, CSR_MHPMCOUNTER3 + 1
  csrr t5, CSR_MHPMCOUNTER3
  csrr t4, minstret
  csrr t3, mcycle
  lpsetup 1, s1, 3f
  /* one output per pass; the first bundle extracts the previous output */
  arwr 0, ARSEL_A, s6
  extrp t1, 0, 16, RND_TWOS, 1
  dld a0, a1, 0, 1
  dld a2, a3, 0, 1
  dld a4, a5, 0, 1
  cmul.f 0, a0, a1
  dld a6, a7, 0, 1
  cmac.f 0, a2, a3
  dld a0, a1, 0, 1
  cmac.f 0, a4, a5
  dld a2, a3, 0, 1
  cmac.f 0, a6, a7
  dld a4, a5, 0, 1
  cmac.f 0, a0, a1
  dld a6, a7, 0, 1
  cmac.f 0, a2, a3
  lpsetup 0, s0, 1f
  .rept 2
  dld a0, a1, 0, 1
  cmac.f 0, a4, a5
  dld a2, a3, 0, 1
  cmac.f 0, a6, a7
  dld a4, a5, 0, 1
  cmac.f 0, a0, a1
  dld a6, a7, 0, 1
  cmac.f 0, a2, a3
  .endr
1:
  arsw t1, 3, AM_POSTM
  cmac.f 0, a4, a5
  addi s6, s6, 4
  cmac.f 0, a6, a7
3:
  /* the last output */
  extrp t1, 0, 16, RND_TWOS, 1
  arsw t1, 3, AM_POSTM
  csrr t0, mcycle
  csrr t1, minstret
  csrr t2, CSR_MHPMCOUNTER3
  sub t3, t0, t3
  sub t4, t1, t4
  sub t5, t2, t5
  csrr t0, CSR_MHPMCOUNTER3 + 1
  sub s7, t0, s7
  /* AR1 linear again */
  arwr 1, ARSEL_L, zero
  mv ra, s11
  ret
