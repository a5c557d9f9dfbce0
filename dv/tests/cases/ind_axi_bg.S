/* ind_axi_bg: background program of od_test_ind_axi_slave. Reserves three regions for the AXI
   master agent and announces them through mscratch (od_axi_mbox commands): 512 B of X DTCM,
   2 KB of Y DTCM ending at a 4 KB boundary and 4 KB of ITCM (.idata) from a 4 KB boundary; the
   program never touches them. While the agent runs its sequence the program keeps both DTCMs
   and the store buffer busy: dual loads walking modulo buffers in X and Y DTCM, their sum, and
   a store per iteration into a ring in X DTCM. The sum is checked against a scalar computation
   (ITER * (2 * sum(x) + sum(y)): the Y buffer is twice as long as the X buffer). START before
   the loop, STOP after it: the test's sequence must be complete by then. ITER is the length
   of the run (the test's sequence must fit in it). */
#include "od_test.h"

/* ---- test-bench commands (od_axi_mbox): mscratch = (argument << 8) | command ------------- */
#define TB_REGION  0x01
#define TB_SIZE    0x02
#define TB_START   0x10
#define TB_STOP    0x11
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

#define N_X  256          /* words */
#define N_Y  512
#define ITER 160          /* passes over the Y buffer */

  .text
  .globl main
main:
  OD_DSP_INIT
  /* pseudo-random contents of both buffers */
  li t0, 0x2468ace1
  li t1, 1103515245
  li t2, 12345
  la a0, xwork
  li a1, N_X
1:
  mul t0, t0, t1
  add t0, t0, t2
  sw t0, 0(a0)
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, 1b
  la a0, ywork
  li a1, N_Y
2:
  mul t0, t0, t1
  add t0, t0, t2
  sw t0, 0(a0)
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, 2b
  /* expected sum, scalar: s3 = ITER * (2 * sum(x) + sum(y)) */
  li s3, 0
  la a0, xwork
  li a1, N_X
3:
  lw t0, 0(a0)
  add s3, s3, t0
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, 3b
  slli s3, s3, 1
  la a0, ywork
  li a1, N_Y
4:
  lw t0, 0(a0)
  add s3, s3, t0
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, 4b
  li t0, ITER
  mul s3, s3, t0

  tb_region axi_xbuf, 512
  tb_region axi_ybuf, 2048
  tb_region axi_ibuf, 4096
  tb_cmd TB_START

  /* AR0: X modulo over xwork, AR1: Y modulo over ywork, both +4 */
  la t0, xwork
  arwr 0, ARSEL_A, t0
  arwr 0, ARSEL_B, t0
  li t0, N_X * 4
  arwr 0, ARSEL_L, t0
  la t0, ywork
  arwr 1, ARSEL_A, t0
  arwr 1, ARSEL_B, t0
  li t0, N_Y * 4
  arwr 1, ARSEL_L, t0
  li t0, 4
  arwr 0, ARSEL_M, t0
  arwr 1, ARSEL_M, t0
  li s0, 0
  la s2, ring
  li s4, 0
  li s1, ITER * N_Y / 8
5:
  dld a0, a1, 0, 1
  dld a2, a3, 0, 1
  dld a4, a5, 0, 1
  dld a6, a7, 0, 1
  add s0, s0, a0
  add s0, s0, a1
  dld a0, a1, 0, 1
  add s0, s0, a2
  add s0, s0, a3
  dld a2, a3, 0, 1
  add s0, s0, a4
  add s0, s0, a5
  dld a4, a5, 0, 1
  add s0, s0, a6
  add s0, s0, a7
  dld a6, a7, 0, 1
  add s0, s0, a0
  add s0, s0, a1
  add s0, s0, a2
  add s0, s0, a3
  add s0, s0, a4
  add s0, s0, a5
  add s0, s0, a6
  add s0, s0, a7
  /* one store per iteration into a 64-word ring */
  add t0, s2, s4
  sw s0, 0(t0)
  addi s4, s4, 4
  andi s4, s4, 255
  addi s1, s1, -1
  bnez s1, 5b

  tb_cmd TB_STOP
  bne s0, s3, fail
  OD_PASS
fail:
  OD_FAIL(1)

  .data
  .balign 512
axi_xbuf:
  .space 512
  .balign 4
xwork:
  .space N_X * 4

  .bss
  .balign 4
ring:
  .space 256

  /* Y DTCM: the program's buffer, then the agent's region ending at the 4 KB boundary */
  .section .ydata, "aw"
  .balign 2048
ywork:
  .space N_Y * 4
axi_ybuf:
  .space 2048

  /* ITCM: the agent's region */
  .section .idata, "aw"
  .balign 4096
axi_ibuf:
  .space 4096
