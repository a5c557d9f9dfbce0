/* bf16_dot: a BF16 dot product of 256 elements (128 packed words from X DTCM and 128 from Y
   DTCM) with four FP32 accumulators (the architecture's next-release BF16 dot product: with
   four accumulators a BF16 dot-product inner loop fed by dual loads runs two BF16 MACs per
   cycle; doc/isa.rst, BF16 operations: BFDOT one per cycle at the FPU's FPR latency,
   FPU_LAT_FPR = 4, so each accumulator is read four bundles after it was written).
   Kernel (run_dot): hardware loop 0 over a body of eight bundles, each one dual load (slot 0)
   and one BFDOT (slot 1) into f0, f1, f2, f3 in turn, software-pipelined with four register
   pairs loaded two bundles before their BFDOT; two dual loads before the loop; count s0
   passes of eight BFDOTs (s0 = 16: the 128 words; the last pass loads two words past the end
   that nothing uses). The body starts on a fetch line. frm = RNE.
   The dot product runs with s0 = 1 and s0 = 16 from an invalidated loop buffer; between the
   two the difference is 15 passes of the body (120 BFDOTs, 240 BF16 multiply-accumulates,
   240 instructions):
     result #0 = 100 * 240 / (cycles(16) - cycles(1)): BF16 MACs per cycle in the inner loop,
                 in hundredths (the architecture's figure: two per cycle, limit >= 200);
     result #1 = 100 * (instructions(16) - instructions(1)) / (cycles(16) - cycles(1)): the
                 inner loop's instructions per cycle in hundredths (informative);
     result #2 = cycles of the whole 256-element product, from the first dual load to the
                 end of the loop (informative);
     result #3 = ITCM line reads of the whole product (informative).
   The four accumulators and their sum (f0 + f1) + (f2 + f3) (FADD.S, RNE) are checked against
   the values of bf16dot_data.inc (an exact computation of the page's BFDOT, one rounding per
   step); the scoreboard checks every retired instruction against the reference model.
   Measured on npu-control. */
#include "od_test.h"
#include "bf16dot_data.inc"

/* 32-bit encodings only: the fetch-line layout below is exact */
  .option norvc

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_FP_INIT
  OD_LOOP_INIT
  li t0, 4
  arwr 0, ARSEL_M, t0
  arwr 1, ARSEL_M, t0
  li s0, 1
  jal run_dot
  mv s2, t3
  mv s3, t4
  li s0, 16
  jal run_dot
  mv s4, t3
  mv s5, t4
  mv s6, t5
  /* the four accumulators and their sum */
  fmv.x.w t0, f0
  check_eq t0, BF16DOT_F0, 1
  fmv.x.w t0, f1
  check_eq t0, BF16DOT_F1, 2
  fmv.x.w t0, f2
  check_eq t0, BF16DOT_F2, 3
  fmv.x.w t0, f3
  check_eq t0, BF16DOT_F3, 4
  fadd.s f4, f0, f1, rne
  fadd.s f5, f2, f3, rne
  fadd.s f6, f4, f5, rne
  fmv.x.w t0, f6
  check_eq t0, BF16DOT_SUM, 5
  /* #0: BF16 MACs per cycle in the inner loop */
  sub t1, s4, s2
  li t0, 100 * 240
  divu t0, t0, t1
  OD_RESULT t0
  /* #1: inner-loop instructions per cycle */
  sub t0, s5, s3
  li t2, 100
  mul t0, t0, t2
  divu t0, t0, t1
  OD_RESULT t0
  /* #2: cycles of the whole product; #3: its ITCM reads */
  OD_RESULT s4
  OD_RESULT s6
  OD_PASS

/* run_dot: s0 passes of eight BFDOTs into f0..f3 (cleared first); t3 = cycles, t4 = retired
   instructions, t5 = ITCM line reads, from the first dual load to the end of the loop */
run_dot:
  la t0, ba
  arwr 0, ARSEL_A, t0
  la t0, bb
  arwr 1, ARSEL_A, t0
  fmv.w.x f0, zero
  fmv.w.x f1, zero
  fmv.w.x f2, zero
  fmv.w.x f3, zero
  fsrmi 0
  lbctl LB_INVAL
  .balign 8
  csrr t5, CSR_MHPMCOUNTER3
  csrr t4, minstret
  csrr t3, mcycle
  dld a4, a5, 0, 1
  dld a6, a7, 0, 1
  lpsetup 0, s0, 1f
  .rept 2
  dld a0, a1, 0, 1
  bfdot f0, a4, a5
  dld a2, a3, 0, 1
  bfdot f1, a6, a7
  dld a4, a5, 0, 1
  bfdot f2, a0, a1
  dld a6, a7, 0, 1
  bfdot f3, a2, a3
  .endr
1:
  csrr t0, mcycle
  csrr t1, minstret
  csrr t2, CSR_MHPMCOUNTER3
  sub t3, t0, t3
  sub t4, t1, t4
  sub t5, t2, t5
  ret

