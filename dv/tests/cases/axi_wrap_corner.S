/* axi_wrap_corner: the requirements' corner case "a dual X/Y load and an AXI burst hitting one
   bank in the cycle a modulo pointer wraps" (od_test_axi_wrap). Dual loads walk modulo buffers
   in X and Y DTCM, one per cycle (pairs of dual load + ADD, software-pipelined over four
   rotating registers, 60 dual loads per loop iteration, 4 iterations per run), so that the Y
   pointer wraps every P dual loads while the AXI master agent bursts into the reserved Y
   region. Four modulo configurations of the Y pointer (X: P words, +4, wrapping in the same
   dual loads):
     0  6 words, +4   (forward wrap, banks alternate)
     1  5 words, +4   (odd length: the access before and after the wrap use one bank)
     2  8 words, +8   (every access in bank 0: the slave gets forced cycles)
     3  6 words, -4   (backward wrap)
   Each configuration is announced (MODBASE, MODCFG) and run eleven times (PHASE c, k): the
   test bench starts its bursts k cycles later in run k, so that over the runs the bursts meet
   the wrap in every alignment (forced cycles come every eleven cycles). The Y words added in
   each run are checked against a scalar sum over one period of the walk. */
#include "od_test.h"

/* ---- test-bench commands (od_axi_mbox): mscratch = (argument << 8) | command ------------- */
#define TB_REGION  0x01
#define TB_SIZE    0x02
#define TB_STOP    0x11
#define TB_PHASE   0x40
#define TB_MODBASE 0x41
#define TB_MODCFG  0x42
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

#define ITERS  4
#define NPHASE 11

/* four dual loads, each adding the Y word loaded two bundles earlier */
.macro wgroup
  dld zero, a2, 0, 1
  add s0, s0, a0
  dld zero, a3, 0, 1
  add s0, s0, a1
  dld zero, a0, 0, 1
  add s0, s0, a2
  dld zero, a1, 0, 1
  add s0, s0, a3
.endm

/* one configuration: c, Y length (bytes), Y step, period P (dual loads per wrap); the Y
   pointer starts at the base, the expected sum is (60 * ITERS / P) * (sum over one period) */
.macro config c, ylen, ystep, per
  la t0, xmod
  arwr 0, ARSEL_B, t0
  li t0, (\per) * 4
  arwr 0, ARSEL_L, t0
  li t0, 4
  arwr 0, ARSEL_M, t0
  la t0, ymod
  arwr 1, ARSEL_B, t0
  li t0, \ylen
  arwr 1, ARSEL_L, t0
  li t0, \ystep
  arwr 1, ARSEL_M, t0
  /* scalar sum over one period: from the base, step, wrap by the length */
  la a0, ymod
  li s3, 0
  li t1, 0                 /* offset */
  li t2, \per
1:
  add t0, a0, t1
  lw t0, 0(t0)
  add s3, s3, t0
  addi t1, t1, \ystep
  bgez t1, 2f
  addi t1, t1, \ylen
2:
  li t0, \ylen
  blt t1, t0, 3f
  sub t1, t1, t0
3:
  addi t2, t2, -1
  bnez t2, 1b
  li t0, 60 * ITERS / (\per)
  mul s3, s3, t0
  /* announce the walk */
  la t6, ymod
  ori t6, t6, TB_MODBASE
  csrw mscratch, t6
  li t6, ((((\ylen) & 0xfff) << 20) | (((\ystep) & 0xfff) << 8) | TB_MODCFG)
  csrw mscratch, t6
  li s1, 0
4:
  slli t6, s1, 8
  li t0, ((\c) << 16) | TB_PHASE
  or t6, t6, t0
  csrw mscratch, t6
  jal walk
  bne s0, s3, fail
  addi s1, s1, 1
  li t0, NPHASE
  bne s1, t0, 4b
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  li t0, 0x7e57c0de
  li t1, 1103515245
  li t2, 12345
  la a0, ymod
  li a1, 8
5:
  mul t0, t0, t1
  add t0, t0, t2
  sw t0, 0(a0)
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, 5b
  tb_region axi_buf, 2048
  config 0, 24, 4, 6
  config 1, 20, 4, 5
  config 2, 32, 8, 4
  config 3, 24, -4, 6
  tb_cmd TB_STOP
  OD_PASS
fail:
  OD_FAIL(1)

/* walk: pointers to the bases, then 60 * ITERS dual loads; s0 = sum of their Y words */
  .balign 8
walk:
  la t0, xmod
  arwr 0, ARSEL_A, t0
  la t0, ymod
  arwr 1, ARSEL_A, t0
  li s0, 0
  li t5, ITERS
  dld zero, a0, 0, 1
  dld zero, a1, 0, 1
  .balign 8
6:
  .rept 15
  wgroup
  .endr
  addi t5, t5, -1
  bnez t5, 6b
  ret

  .data
  .balign 8
xmod:
  .space 32

  .section .ydata, "aw"
  .balign 256
ymod:
  .space 32
  /* reserved for the AXI master agent */
  .balign 2048
axi_buf:
  .space 2048
