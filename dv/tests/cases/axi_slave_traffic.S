/* axi_slave_traffic: AXI slave bursts into Y DTCM during DSP inner loops (od_test_axi_traffic;
   the requirements' target: at least 0.5 beats per cycle, the core slowed by at most 10 %).
   Two kernels, both on dual loads (AR pointers +4, modulo over their buffers, so the Y reads
   alternate banks and the pointers wrap at the end of each pass); no MAC instruction:
   * stream: the FIR's bank pattern, one dual load per cycle: 32 dual loads per iteration,
     each paired with an ADD16 that sums the Y samples lane by lane (the X word is loaded and
     discarded, rd_x = x0); eight passes over 256 Y words;
   * dot: a Q15 dot product over 512 sample pairs (256 words in X DTCM, 256 in Y DTCM), two
     passes: one dual load per word pair, the lanes split with PKLL16 / PKHH16 (a sample in the
     upper half, the lower half zero) and multiplied with MULH, which gives the exact 32-bit
     product of two Q15 samples, summed modulo 2^32; one Y read every six cycles or so.
   Both results are checked against scalar LH computations.
   Runs, each announced to the test bench through mscratch (od_axi_mbox):
     warm-up of both kernels under random traffic (START 0 ... STOP)
     window 1  stream, no traffic: C1            window 5  dot, no traffic: C5
     window 2  stream, 64-bit write bursts streaming into the reserved Y region (START 1)
     window 3  stream, read bursts streaming from it (START 2)
     window 4  stream, writes and reads together (START 3)
     window 6  dot, writes and reads together (START 3)
   Figures (slowdowns in hundredths of a percent, 10000 * (Ck - C) / C, signed):
     #0..#2  stream slowdown in windows 2, 3, 4
     #3..#5  (test bench, first FIGURES) beats per cycle x 1000 into Y DTCM in windows 2, 3, 4
     #6      dot slowdown in window 6
     #7      (test bench, second FIGURES) beats per cycle x 1000 in window 6
     #8..#13 cycles C1..C6 (informative) */
#include "od_test.h"

/* ---- test-bench commands (od_axi_mbox): mscratch = (argument << 8) | command ------------- */
#define TB_REGION  0x01
#define TB_SIZE    0x02
#define TB_START   0x10
#define TB_STOP    0x11
#define TB_BEGIN   0x20
#define TB_END     0x21
#define TB_FIGURES 0x30
.macro tb_cmd cmd, arg=0
  li t6, (((\arg) << 8) | (\cmd))
  csrw mscratch, t6
.endm
.macro tb_region sym, size
  la t6, \sym
  ori t6, t6, TB_REGION
  csrw mscratch, t6
  li t6, ((\size) | TB_SIZE)
  csrw mscratch, t6
.endm

#define N      256        /* words per buffer (two Q15 samples each) */
#define PASSES 2
#define SPASSES 8         /* passes of the stream kernel */

/* about n cycles without memory access */
.macro delay n
  li t0, \n
98:
  addi t0, t0, -1
  bnez t0, 98b
.endm

/* one word pair: s0 += x.lo * y.lo + x.hi * y.hi */
.macro dot2 xr, yr
  pkll16 t0, zero, \xr
  pkll16 t1, zero, \yr
  pkhh16 t2, zero, \xr
  pkhh16 t3, zero, \yr
  mulh t0, t0, t1
  mulh t2, t2, t3
  add s0, s0, t0
  add s0, s0, t2
.endm

/* one measured run k: window k around the kernel, cycles to reg, sum checked */
.macro run k, reg
  tb_cmd TB_BEGIN, \k
  csrr s5, mcycle
  jal kernel
  csrr s6, mcycle
  tb_cmd TB_END, \k
  sub \reg, s6, s5
  bne s0, s3, fail
.endm

/* the same with the stream kernel */
.macro srun k, reg
  tb_cmd TB_BEGIN, \k
  csrr s5, mcycle
  jal stream
  csrr s6, mcycle
  tb_cmd TB_END, \k
  sub \reg, s6, s5
  bne s0, s4, fail
.endm

/* figure: 10000 * (c - c0) / c0 */
.macro slowdown c, c0
  sub t0, \c, \c0
  li t4, 10000
  mul t0, t0, t4
  div t0, t0, \c0
  OD_RESULT t0
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  /* pseudo-random Q15 samples */
  li t0, 0x13579bdf
  li t1, 1103515245
  li t2, 12345
  la a0, xs
  li a1, N
1:
  mul t0, t0, t1
  add t0, t0, t2
  sw t0, 0(a0)
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, 1b
  la a0, ys
  li a1, N
4:
  mul t0, t0, t1
  add t0, t0, t2
  sw t0, 0(a0)
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, 4b
  /* reference: s3 = PASSES * sum(x[i] * y[i]) over the halfwords, scalar */
  li s3, 0
  la a0, xs
  la a1, ys
  li a2, 2 * N
2:
  lh t0, 0(a0)
  lh t1, 0(a1)
  mul t0, t0, t1
  add s3, s3, t0
  addi a0, a0, 2
  addi a1, a1, 2
  addi a2, a2, -1
  bnez a2, 2b
  li t0, PASSES
  mul s3, s3, t0
  /* AR0 over xs, AR1 over ys: +4, modulo over the buffer */
  li t0, 4
  arwr 0, ARSEL_M, t0
  arwr 1, ARSEL_M, t0
  li t0, N * 4
  arwr 0, ARSEL_L, t0
  arwr 1, ARSEL_L, t0
  la t0, xs
  arwr 0, ARSEL_A, t0
  arwr 0, ARSEL_B, t0
  la t0, ys
  arwr 1, ARSEL_A, t0
  arwr 1, ARSEL_B, t0

  /* AR2 over xs, AR3 over ys for the stream kernel: the same setup */
  li t0, 4
  arwr 2, ARSEL_M, t0
  arwr 3, ARSEL_M, t0
  li t0, N * 4
  arwr 2, ARSEL_L, t0
  arwr 3, ARSEL_L, t0
  la t0, xs
  arwr 2, ARSEL_A, t0
  arwr 2, ARSEL_B, t0
  la t0, ys
  arwr 3, ARSEL_A, t0
  arwr 3, ARSEL_B, t0
  /* reference of the stream kernel: s4 = SPASSES * the lane sums of ys, modulo 2^16 each */
  li t1, 0
  li t2, 0
  la a0, ys
  li a2, N
5:
  lh t0, 0(a0)
  add t1, t1, t0
  lh t0, 2(a0)
  add t2, t2, t0
  addi a0, a0, 4
  addi a2, a2, -1
  bnez a2, 5b
  li t0, SPASSES
  mul t1, t1, t0
  mul t2, t2, t0
  slli t1, t1, 16
  srli t1, t1, 16
  slli t2, t2, 16
  or s4, t1, t2

  tb_region axi_buf, 2048
  /* warm-up under random traffic */
  tb_cmd TB_START, 0
  jal stream
  bne s0, s4, fail
  jal kernel
  bne s0, s3, fail
  tb_cmd TB_STOP, 0
  delay 400
  /* stream kernel: no traffic, then writes, reads, both */
  srun 1, s7
  tb_cmd TB_START, 1
  delay 200
  srun 2, s8
  tb_cmd TB_STOP, 1
  delay 400
  tb_cmd TB_START, 2
  delay 200
  srun 3, s9
  tb_cmd TB_STOP, 2
  delay 400
  tb_cmd TB_START, 3
  delay 200
  srun 4, s10
  tb_cmd TB_STOP, 3
  delay 400
  slowdown s8, s7
  slowdown s9, s7
  slowdown s10, s7
  tb_cmd TB_FIGURES
  /* dot product: no traffic, then writes and reads together */
  run 5, s11
  tb_cmd TB_START, 3
  delay 200
  run 6, s2
  tb_cmd TB_STOP, 3
  delay 400
  slowdown s2, s11
  tb_cmd TB_FIGURES
  OD_RESULT s7
  OD_RESULT s8
  OD_RESULT s9
  OD_RESULT s10
  OD_RESULT s11
  OD_RESULT s2
  OD_PASS
fail:
  OD_FAIL(1)

/* kernel: s0 = PASSES passes of the dot product over AR0/AR1 (pointers wrap to the start) */
  .balign 8
kernel:
  li s0, 0
  li t5, PASSES * N / 4
3:
  dld a0, a1, 0, 1
  dld a2, a3, 0, 1
  dld a4, a5, 0, 1
  dld a6, a7, 0, 1
  dot2 a0, a1
  dot2 a2, a3
  dot2 a4, a5
  dot2 a6, a7
  addi t5, t5, -1
  bnez t5, 3b
  ret

/* stream: s0 = lane sums (ADD16) of SPASSES passes over ys through AR3; AR2 reads xs and the
   X words are discarded. Software-pipelined over four rotating registers: each ADD16 adds the
   word loaded two bundles earlier, so the loop body is pairs of dual load + ADD16, one pair
   per cycle. The two words loaded ahead at the end are not added, and both pointers step back
   over them (ARADDI, modulo), so every call covers exactly SPASSES passes from one start. */
.macro sgroup
  dld zero, a2, 2, 3
  add16 s0, s0, a0
  dld zero, a3, 2, 3
  add16 s0, s0, a1
  dld zero, a0, 2, 3
  add16 s0, s0, a2
  dld zero, a1, 2, 3
  add16 s0, s0, a3
.endm
  .balign 8
stream:
  li s0, 0
  li t5, SPASSES * N / 32
  dld zero, a0, 2, 3
  dld zero, a1, 2, 3
  .balign 8
6:
  .rept 8
  sgroup
  .endr
  addi t5, t5, -1
  bnez t5, 6b
  araddi 2, -8
  araddi 3, -8
  ret

  .data
  .balign 8
xs:
  .space N * 4

  .section .ydata, "aw"
  .balign 8
ys:
  .space N * 4
  /* reserved for the AXI master agent: the program never accesses it */
  .balign 2048
axi_buf:
  .space 2048
