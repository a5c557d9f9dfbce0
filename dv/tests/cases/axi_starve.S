/* axi_starve: the starvation bound of the AXI slave (od_test_axi_starve; doc/tcm.rst: at the
   reset limit a slave request waits at most eleven cycles, the core loses at most one cycle
   in eleven). The kernel hammers Y DTCM bank 0 every cycle: dual loads with the Y pointer
   stepping +8 (every other word, all in bank 0) modulo over a 1 KB buffer, X +4 modulo over a
   256-byte buffer (X words discarded), one ADD per dual load summing the Y words,
   software-pipelined as pairs of dual load + ADD, 32 per loop iteration; 24 passes. The sum is
   checked against a scalar computation. Runs (od_axi_mbox commands):
     START 0   calibration: the test bench measures the AXI latencies with the banks free
               (the program only counts down)
     window 1  no traffic: C1
     window 2  one AXI request at a time, full strobes (START 1)
     window 3  writes and reads streaming, full strobes (START 2)
     window 4  writes streaming with partial strobes, reads (START 3): the partial-write case
   Figures: #0..#2 = 10000 * (Ck - C1) / Ck for windows 2..4 (cycles lost in hundredths of a
   percent of the run), the test bench's #3..#7 (FIGURES), #8..#11 = C1..C4. */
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

#define NY      256       /* Y buffer words (bank 0: the even ones) */
#define NX      64
#define HPASSES 24

.macro delay n
  li t0, \n
98:
  addi t0, t0, -1
  bnez t0, 98b
.endm

/* measured run k: cycles to reg, sum checked */
.macro hrun k, reg
  tb_cmd TB_BEGIN, \k
  csrr s5, mcycle
  jal hammer
  csrr s6, mcycle
  tb_cmd TB_END, \k
  sub \reg, s6, s5
  bne s0, s4, fail
.endm

/* figure: 10000 * (c - c1) / c */
.macro lost c, c1
  sub t0, \c, \c1
  li t4, 10000
  mul t0, t0, t4
  div t0, t0, \c
  OD_RESULT t0
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  li t0, 0x0badcafe
  li t1, 1103515245
  li t2, 12345
  la a0, yham
  li a1, NY
1:
  mul t0, t0, t1
  add t0, t0, t2
  sw t0, 0(a0)
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, 1b
  /* reference: s4 = HPASSES * sum of the even words */
  li s4, 0
  la a0, yham
  li a1, NY / 2
2:
  lw t0, 0(a0)
  add s4, s4, t0
  addi a0, a0, 8
  addi a1, a1, -1
  bnez a1, 2b
  li t0, HPASSES
  mul s4, s4, t0
  /* AR0: X +4 modulo NX words; AR1: Y +8 modulo NY words */
  la t0, xs
  arwr 0, ARSEL_A, t0
  arwr 0, ARSEL_B, t0
  li t0, NX * 4
  arwr 0, ARSEL_L, t0
  li t0, 4
  arwr 0, ARSEL_M, t0
  la t0, yham
  arwr 1, ARSEL_A, t0
  arwr 1, ARSEL_B, t0
  li t0, NY * 4
  arwr 1, ARSEL_L, t0
  li t0, 8
  arwr 1, ARSEL_M, t0

  tb_region axi_buf, 2048
  tb_cmd TB_START, 0
  delay 3000
  tb_cmd TB_STOP, 0
  delay 300
  hrun 1, s7
  tb_cmd TB_START, 1
  delay 100
  hrun 2, s8
  tb_cmd TB_STOP, 1
  delay 400
  tb_cmd TB_START, 2
  delay 100
  hrun 3, s9
  tb_cmd TB_STOP, 2
  delay 400
  tb_cmd TB_START, 3
  delay 100
  hrun 4, s10
  tb_cmd TB_STOP, 3
  delay 400
  lost s8, s7
  lost s9, s7
  lost s10, s7
  tb_cmd TB_FIGURES
  OD_RESULT s7
  OD_RESULT s8
  OD_RESULT s9
  OD_RESULT s10
  OD_PASS
fail:
  OD_FAIL(1)

/* hammer: s0 = sum over HPASSES passes of the bank-0 words through AR1 (AR0 reads X and is
   discarded). Four rotating registers; each ADD adds the word loaded two bundles earlier. The
   two words loaded ahead at the end are not added and both pointers step back over them. */
.macro hgroup
  dld zero, a2, 0, 1
  add s0, s0, a0
  dld zero, a3, 0, 1
  add s0, s0, a1
  dld zero, a0, 0, 1
  add s0, s0, a2
  dld zero, a1, 0, 1
  add s0, s0, a3
.endm
  .balign 8
hammer:
  li s0, 0
  li t5, HPASSES * NY / 2 / 32
  dld zero, a0, 0, 1
  dld zero, a1, 0, 1
  .balign 8
3:
  .rept 8
  hgroup
  .endr
  addi t5, t5, -1
  bnez t5, 3b
  araddi 0, -8
  araddi 1, -16
  ret

  .data
  .balign 8
xs:
  .space NX * 4

  .section .ydata, "aw"
  .balign 8
yham:
  .space NY * 4
  /* reserved for the AXI master agent */
  .balign 2048
axi_buf:
  .space 2048
