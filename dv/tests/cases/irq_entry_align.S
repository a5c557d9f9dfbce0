/*
 * irq_entry_align: interrupt entry to a handler whose first instruction straddles two fetch
 * lines (doc/trap.rst, Entry and return latency, cycle by cycle; doc/irq.rst, Entry latency
 * budget; doc/fetch.rst, Interrupt vector read). The specification's figure: the handler
 * redirect, like every redirect, reads the handler's line and its successor in one cycle, so
 * the entry takes the same number of cycles whatever the handler's alignment, the 32-bit first
 * instruction at halfword 3 of a line included (the nominal seven cycles of the cycle table).
 * Four handlers of one source, their first instruction a 32-bit CSRR of mcycle at halfword
 * 0, 1, 2 and 3 of a line (the last straddles two lines). For each, three runs of: a pin pulse
 * requested from the interrupt agent 16 cycles after the command, mcycle read just before the
 * command, then a straight run of independent ALU pairs, during which the request is taken,
 * then a wait for the handler's flag. The handler's first instruction reads mcycle, so
 * (handler mcycle - main mcycle) is the entry latency plus a constant of the program; the runs
 * of one handler must agree (the entry is deterministic), and the handlers are compared with
 * the aligned one:
 *   result #0, #1, #2 = entry(halfword 1, 2, 3) - entry(halfword 0) in cycles: 0 each.
 * The interrupt monitor measures every entry against the bound of 12 cycles and prints it
 * (IRQ ENTRY lines), every return against the bound of 8.
 */
#include "od_irq.h"

  .option norvc
  .option norelax

#define SRC  6
#define RUNS 3

/* s6 = latency figure of the last run with handler h, checked equal over the runs (code) */
.macro runs h, code
  vtab_set vtab, SRC, \h
  vtab_use vtab
  li s7, RUNS
  li s6, -1
1:
  jal ra, one_run
  bltz s6, 2f
  beq a0, s6, 2f
  OD_FAIL(\code)
2:
  mv s6, a0
  addi s7, s7, -1
  bnez s7, 1b
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  OD_TRAP_INIT od_ss_trap_vector
  irq_expect 4 * RUNS
  irq_src SRC, 5, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE
  runs h_0, 10
  mv s8, s6
  runs h_1, 11
  mv s9, s6
  runs h_2, 12
  mv s10, s6
  runs h_3, 13
  mv s11, s6
  irq_off
  sub a0, s9, s8
  OD_RESULT a0
  sub a0, s10, s8
  OD_RESULT a0
  sub a0, s11, s8
  OD_RESULT a0
  OD_PASS

/* one_run: a0 = handler mcycle - main mcycle; the request is taken in the ALU run */
  .balign 8
one_run:
  li s5, 0
  li s4, 0
  li t6, (0xA << 28) | ((SRC | (16 << 7)) << 8) | IRQC_PULSE
  csrr s3, mcycle
  csrw mscratch, t6
  .rept 64
  addi a1, a1, 1
  addi a2, a2, 1
  .endr
  li t0, 400
3:
  bnez s5, 4f
  addi t0, t0, -1
  bnez t0, 3b
  OD_FAIL(20)
4:
  sub a0, s4, s3
  ret

/* the handlers: CSRR mcycle first (32-bit), at halfword 0, 1, 2, 3 of a line; the padding
   before them is never executed */
  .balign 8
h_0:
  csrr s4, mcycle
  li s5, 1
  mret

  .balign 8
  .2byte 0x0001
h_1:
  csrr s4, mcycle
  li s5, 1
  mret

  .balign 8
  .2byte 0x0001
  .2byte 0x0001
h_2:
  csrr s4, mcycle
  li s5, 1
  mret

  .balign 8
  .2byte 0x0001
  .2byte 0x0001
  .2byte 0x0001
h_3:
  csrr s4, mcycle
  li s5, 1
  mret

  .balign 8
h_unexpected:
  OD_FAIL(60)

  .globl od_trap_other
od_trap_other:
  OD_FAIL(61)

  IRQ_VTAB vtab, h_unexpected
