/* dbg_mem_starve: debug memory reads of a Y DTCM bank that the core reads in every cycle while
   the AXI slave streams into the same DTCM (doc/tcm.rst, Starvation counters and forced slot;
   doc/debug.rst, Accesses and latency), with the debug sequence mem_starve
   (od_test_dbg_mem_starve). The program fills yham with a linear congruential sequence
   (x = x * 1103515245 + 12345 from 0x0badcafe), announces yham and then axi_buf with the
   commands of the AXI tests (od_axi_mbox REGION and SIZE; only axi_buf gets AXI traffic),
   sends SYNC 1 and hammers bank 0 of yham: dual loads with the Y pointer stepping +8 (every
   other word, bank 0) modulo over yham, for HPASSES passes, summed and checked against a scalar
   computation. WAIT 2 ends the test. */
#include "od_dbg_test.h"

#define TB_REGION  0x01
#define TB_SIZE    0x02
#define NY      256
#define NX      64
#define HPASSES 160

  .text
  .globl main
main:
  OD_DSP_INIT
  /* yham first (its address for the sequence; no AXI traffic goes there), then axi_buf */
  la t6, yham
  ori t6, t6, TB_REGION
  csrw mscratch, t6
  li t6, ((NY * 4) | TB_SIZE)
  csrw mscratch, t6
  la t6, axi_buf
  ori t6, t6, TB_REGION
  csrw mscratch, t6
  li t6, (2048 | TB_SIZE)
  csrw mscratch, t6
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
  dbg_expect 1
  dbg_sync 1
  jal hammer
  bne s0, s4, fail
  dbg_wait 2
  dbg_tail
  OD_PASS
fail:
  OD_FAIL(1)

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
  .balign 256
  .globl yham
yham:
  .space NY * 4
  .balign 2048
axi_buf:
  .space 2048
