/* fft_bfly: one radix-2 decimation-in-time stage of a 128-point complex Q15 FFT, in place:
   64 butterflies of a = x[k], b = x[k + 64] with the twiddle factor w = W^k (doc/isa.rst,
   Complex MAC; SIMD ALU operations). Per butterfly: a dual load of b (X DTCM, AR0) and w (Y
   DTCM, AR1), an address-register load of a (AR2), t = b w with CMUL.f and EXTRP sh 17 (t / 2,
   rounded half up, saturated), a / 2 with SRARI16, a' = a / 2 + t (ADD16), b' = a / 2 - t
   (SUB16), stored through AR4 and AR5 (the stage scales by 1/2 so that it cannot overflow).
   Two butterflies per pass of hardware loop 0 on the two accumulator pairs (a0/a1, a2/a3).
   The stage runs with 2 and with 32 passes from an invalidated loop buffer (the data of the
   first run are restored before the second):
     result #0 = 100 * (cycles(32) - cycles(2)) / 60, rounded up: cycles per butterfly in the
                 loop, in hundredths (informative: the architecture sets no figure);
     result #1 = 100 * (instructions(32) - instructions(2)) / (cycles(32) - cycles(2)): the
                 loop's instructions per cycle in hundredths (informative);
     result #2 = cycles of the 64-butterfly stage (informative).
   The sum of the 128 points after the stage is checked against fft_data.inc (an exact
   computation of the page's formulas); the scoreboard checks every retired instruction and
   store against the reference model. Measured on npu-control. */
#include "od_test.h"
#include "fft_data.inc"

/* 32-bit encodings only: the fetch-line layout below is exact */
  .option norvc

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  li t0, 4
  .irp r, 0, 1, 2, 4, 5
  arwr \r, ARSEL_M, t0
  .endr
  /* keep a copy of the input: the short run changes the first four points of each half */
  la t0, fx
  la t1, fx_copy
  li t2, 128
1:
  lw t3, 0(t0)
  sw t3, 0(t1)
  addi t0, t0, 4
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 1b
  li s0, 2
  jal ra, run_stage
  mv s2, t3
  mv s3, t4
  la t0, fx
  la t1, fx_copy
  li t2, 128
1:
  lw t3, 0(t1)
  sw t3, 0(t0)
  addi t0, t0, 4
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 1b
  li s0, 32
  jal ra, run_stage
  mv s4, t3
  mv s5, t4
  /* the 128 points after the stage */
  la t0, fx
  li t1, 128
  li t2, 0
1:
  lw t3, 0(t0)
  add t2, t2, t3
  addi t0, t0, 4
  addi t1, t1, -1
  bnez t1, 1b
  check_eq t2, FFT_SUM, 1
  /* #0: cycles per butterfly in the loop, rounded up */
  sub t1, s4, s2
  li t0, 100
  mul t0, t1, t0
  addi t0, t0, 59
  li t2, 60
  divu t0, t0, t2
  OD_RESULT t0
  /* #1: instructions per cycle in the loop */
  sub t0, s5, s3
  li t2, 100
  mul t0, t0, t2
  divu t0, t0, t1
  OD_RESULT t0
  /* #2: cycles of the stage */
  OD_RESULT s4
  OD_PASS

/* run_stage: s0 passes of two butterflies from k = 0; t3 = cycles, t4 = instructions */
run_stage:
  la t0, fx + 256
  arwr 0, ARSEL_A, t0
  arwr 5, ARSEL_A, t0
  la t0, fw
  arwr 1, ARSEL_A, t0
  la t0, fx
  arwr 2, ARSEL_A, t0
  arwr 4, ARSEL_A, t0
  lbctl LB_INVAL
  .balign 8
  csrr t4, minstret
  csrr t3, mcycle
  nop
  lpsetup 0, s0, 1f
  dld s2, s3, 0, 1
  arlw s4, 2, AM_POSTM
  dld s5, s6, 0, 1
  arlw s7, 2, AM_POSTM
  cmul.f 0, s2, s3
  srari16 s4, s4, 1
  cmul.f 1, s5, s6
  srari16 s7, s7, 1
  extrp t0, 0, 17, RND_TWOS, 1
  extrp t1, 2, 17, RND_TWOS, 1
  add16 t2, s4, t0
  sub16 t5, s4, t0
  arsw t2, 4, AM_POSTM
  add16 a2, s7, t1
  arsw t5, 5, AM_POSTM
  sub16 a3, s7, t1
  arsw a2, 4, AM_POSTM
  arsw a3, 5, AM_POSTM
1:
  csrr t0, mcycle
  csrr t1, minstret
  sub t3, t0, t3
  sub t4, t1, t4
  ret

  .bss
  .balign 4
fx_copy:
  .space 512
