/* dbg_mem_force: debug memory accesses of a Y DTCM bank that the core reads in every cycle, so
   that each one is granted only through the forced slot of the arbiter (doc/tcm.rst,
   Starvation counters and forced slot; doc/debug.rst, Memory accesses), with the debug
   sequence mem_force (od_test_dbg_mem_force). No AXI traffic: debug is the only requester
   besides the core. The program fills yham with a linear congruential sequence
   (x = x * 1103515245 + 12345 from 0x0badcafe), announces yham and yscr (debug SYNC commands
   with the address as argument; yscr is zero and only the debugger writes it), sends SYNC 1
   and hammers bank 0 of yham: dual loads with the Y pointer stepping +8 (every other word,
   bank 0) modulo over yham, one ADD per dual load, 32 per iteration of a hardware loop (its
   back edge costs no cycle), for HPASSES passes; the sum is checked against a scalar
   computation (failure code 1). WAIT 2 ends the test. */
#include "od_dbg_test.h"

#define NY      256
#define NX      64
#define NSCR    64
#define HPASSES 320

.macro dbg_sync_addr lab
  la t6, \lab
  slli t6, t6, 8
  li t5, (0xA << 28) | DBGC_SYNC
  or t6, t6, t5
  csrw mscratch, t6
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  dbg_sync_addr yham
  dbg_sync_addr yscr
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
  lpsetup 0, t5, 3f
  .rept 8
  hgroup
  .endr
3:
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
  .globl yscr
yscr:
  .space NSCR * 4
