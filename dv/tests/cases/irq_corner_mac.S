/*
 * irq_corner_mac: the requirements' corner case "a MAC in E2 feeding a predicated instruction
 * in the paired slot, with an interrupt between them". Pairs of MACs on one accumulator: the
 * second is predicated on the flags of that accumulator (its predicate register is its
 * accumulator destination, doc/isa.rst), true (PRED_NZ) or false (PRED_Z). Before each of 40
 * runs the program asks for a pin pulse 16 + d cycles later, so the interrupt falls between the
 * two instructions of a pair in some runs (the first in E2 committing during the drain, the
 * second killed and issued again after the return; the monitor's coverage counts entries with a
 * MAC in the drain). The handler clears both accumulators: the return restores them from the
 * shadow stack, so the predicate after the return must still see the value the first MAC wrote.
 * Every MAC, predicated off or not, is checked against the reference model; the program checks
 * the final accumulator values against the same sequence without interrupts.
 */
#include "od_irq.h"

#define SRC  7
#define RUNS 40

.macro pair
  macs 0, s7, s8
  macs 0, s7, s8, PRED_NZ
  macs 2, s7, s8
  macs 2, s8, s7, PRED_Z
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC, h_mac
  vtab_use vtab
  irq_expect RUNS
  irq_src SRC, 5, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE
  li s7, 0x00030005
  li s8, 0x00020003
  li s2, 0
run:
  accclr 0
  accclr 2
  li t6, (0xA << 28) | ((SRC | (16 << 7)) << 8) | IRQC_PULSE
  slli t0, s2, 15
  add t6, t6, t0
  csrw mscratch, t6
  .rept 12
  pair
  .endr
  /* acc0 = 24 * 21 (every second MAC executes), acc2 = 12 * 21 (the PRED_Z ones are off) */
  extr s3, 0
  check_eq s3, 504, 10
  extr s3, 2
  check_eq s3, 252, 11
  li s3, 400
1:
  lw s4, 0(s1)
  addi t0, s2, 1
  beq s4, t0, 2f
  addi s3, s3, -1
  bnez s3, 1b
  OD_FAIL(12)
2:
  addi s2, s2, 1
  li t0, RUNS
  blt s2, t0, run
  irq_off
  OD_PASS

  .balign 8
h_mac:
  accclr 0
  accclr 2
  la t2, state
  lw t0, 0(t2)
  addi t0, t0, 1
  sw t0, 0(t2)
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
