/*
 * irq_mask_race: a mask written while a request arrives (doc/trap.rst, Architectural rules and
 * The trap sequencer: an entry is legal only when MIE, the class enable and P > odlevel,
 * odthresh hold as committed before the interrupt point; CSR writes act before any take that
 * follows them). For each of three masks (odthresh = 15, mstatus.MIE = 0, mie.MEIE = 0) and 32
 * request phases, the bench pulses an edge source (priority 5) 16 + d cycles after a command,
 * the program writes the mask after a run of ALU instructions, runs more ALU instructions, and
 * lifts the mask. The request lands before, at and after the mask write. The handler fails the
 * test when its return PC lies after the mask write, up to the call that lifts it (an entry at
 * an interrupt point where the committed mask forbids it); the reference model checks the same
 * legality.
 * Every run has exactly one entry.
 */
#include "od_irq.h"

#define SRC  11
#define RUNS 32

/* one run: d in s2; mask / unmask instructions given as macro arguments */
.macro race code, mask:vararg
  li s2, 0
1:
  li t6, (0xA << 28) | ((SRC | (16 << 7)) << 8) | IRQC_PULSE
  slli t0, s2, 15
  add t6, t6, t0
  csrw mscratch, t6
  .rept 12
  addi s4, s4, 1
  .endr
  \mask
  .globl mask_\code
mask_\code:
  .rept 24
  addi s4, s4, 1
  .endr
  .globl unmask_\code
unmask_\code:
  call unmask_all
  li s3, 400
2:
  lw s5, 0(s1)
  addi t0, s2, 1
  li t1, \code
  slli t1, t1, 8
  add t0, t0, t1
  beq s5, t0, 3f
  addi s3, s3, -1
  bnez s3, 2b
  OD_FAIL(\code)
3:
  addi s2, s2, 1
  li t0, RUNS
  blt s2, t0, 1b
.endm

  .text
  .globl main
main:
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC, h_race
  vtab_use vtab
  irq_expect 3 * RUNS
  irq_src SRC, 5, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE
  sw zero, 0(s1)
  la t0, mask_0
  sw t0, 4(s1)
  la t0, unmask_0
  sw t0, 8(s1)
  li t2, 15
  race 0, csrw CSR_ODTHRESH, t2
  li t0, (1 << 8)
  sw t0, 0(s1)
  la t0, mask_1
  sw t0, 4(s1)
  la t0, unmask_1
  sw t0, 8(s1)
  race 1, csrci mstatus, 8
  li t0, (2 << 8)
  sw t0, 0(s1)
  la t0, mask_2
  sw t0, 4(s1)
  la t0, unmask_2
  sw t0, 8(s1)
  li t2, OD_MIE_MEIE
  race 2, csrc mie, t2
  irq_off
  OD_PASS

unmask_all:
  csrw CSR_ODTHRESH, zero
  li t0, OD_MIE_MEIE
  csrs mie, t0
  csrsi mstatus, 8
  ret

  /* count in state[0] (low byte); the interrupt point must not lie in [mask, unmask) */
  .balign 8
h_race:
  hsave
  la t2, state
  lw t0, 0(t2)
  addi t0, t0, 1
  sw t0, 0(t2)
  csrr t0, mepc
  lw t1, 4(t2)
  bltu t0, t1, 1f
  lw t1, 8(t2)
  bgtu t0, t1, 1f
  OD_FAIL(40)
1:
  hrestore
  mret

  .balign 8
h_unexpected:
  OD_FAIL(60)

  .globl od_trap_other
od_trap_other:
  OD_FAIL(61)

  IRQ_VTAB vtab, h_unexpected

  .bss
  .balign 4
state:
  .space 16
