/* fft_bfly: one radix-2 decimation-in-time stage of a 128-point complex Q15 FFT, in place:
   64 butterflies of a = x[k], b = x[k + 64] with the twiddle factor w = W^k (doc/isa.rst,
   Complex MAC; SIMD ALU operations). Per butterfly: a dual load of b (X DTCM, AR0) and w (Y
   DTCM, AR1), an address-register load of a (AR2), t = b w with CMUL.f and EXTRP sh 17 (t / 2,
   rounded half up, saturated), a / 2 with SRARI16, a' = a / 2 + t (ADD16), b' = a / 2 - t
   (SUB16), stored through AR4 and AR5 (the stage scales by 1/2 so that it cannot overflow).
   Two butterflies per pass of hardware loop 0 on the two accumulator pairs (a0/a1, a2/a3),
   software-pipelined over two passes (run_stage). The stage runs with 1 and with 31 passes
   (4 and 64 butterflies) from an invalidated loop buffer (the data of the first run are
   restored before the second):
     result #0 = 100 * (cycles(31) - cycles(1)) / 60, rounded up: cycles per butterfly in the
                 loop, in hundredths (informative: the architecture sets no figure; the body
                 is nine bundles for two butterflies, 450 without a stall);
     result #1 = 100 * (instructions(31) - instructions(1)) / (cycles(31) - cycles(1)): the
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
  li s0, 1
  jal ra, run_stage
  mv s8, t3
  mv s9, t4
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
  li s0, 31
  jal ra, run_stage
  mv s10, t3
  mv s11, t4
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
  sub t1, s10, s8
  li t0, 100
  mul t0, t1, t0
  addi t0, t0, 59
  li t2, 60
  divu t0, t0, t2
  OD_RESULT t0
  /* #1: instructions per cycle in the loop */
  sub t0, s11, s9
  li t2, 100
  mul t0, t0, t2
  divu t0, t0, t1
  OD_RESULT t0
  /* #2: cycles of the stage */
  OD_RESULT s10
  OD_PASS

/* run_stage: butterflies k = 0 to 2 s0 + 1 (two per pass, one pair before the loop); t3 =
   cycles, t4 = instructions. Software-pipelined over two stages: a pass runs the first stage of
   pair i (dual loads of b and w, loads of a, CMUL.f into a0/a1 and a2/a3, SRARI16 of a) and the
   second stage of pair i - 1 (EXTRP of both pairs before the CMUL.f that overwrites them,
   ADD16, SUB16, four stores): nine bundles for two butterflies, eight of them with a load or a
   store in slot 0, the ninth the two SRARI16. Uses s2 to s7, a4, a5, t0 to t5. */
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
  /* first stage of pair 0 */
  dld s2, s3, 0, 1
  arlw s4, 2, AM_POSTM
  dld s5, s6, 0, 1
  arlw s7, 2, AM_POSTM
  cmul.f 0, s2, s3
  cmul.f 1, s5, s6
  srari16 a4, s4, 1
  srari16 a5, s7, 1
  nop
  lpsetup 0, s0, 1f
  dld s2, s3, 0, 1
  extrp t0, 0, 17, RND_TWOS, 1
  arlw s4, 2, AM_POSTM
  extrp t1, 2, 17, RND_TWOS, 1
  dld s5, s6, 0, 1
  add16 t2, a4, t0
  arlw s7, 2, AM_POSTM
  sub16 t5, a4, t0
  arsw t2, 4, AM_POSTM
  add16 t2, a5, t1
  arsw t5, 5, AM_POSTM
  sub16 t5, a5, t1
  arsw t2, 4, AM_POSTM
  cmul.f 0, s2, s3
  arsw t5, 5, AM_POSTM
  cmul.f 1, s5, s6
  srari16 a4, s4, 1
  srari16 a5, s7, 1
1:
  /* second stage of the last pair */
  extrp t0, 0, 17, RND_TWOS, 1
  extrp t1, 2, 17, RND_TWOS, 1
  add16 t2, a4, t0
  sub16 t5, a4, t0
  arsw t2, 4, AM_POSTM
  add16 t2, a5, t1
  arsw t5, 5, AM_POSTM
  sub16 t5, a5, t1
  arsw t2, 4, AM_POSTM
  arsw t5, 5, AM_POSTM
  csrr t0, mcycle
  csrr t1, minstret
  sub t3, t0, t3
  sub t4, t1, t4
  ret

  .bss
  .balign 4
fx_copy:
  .space 512
