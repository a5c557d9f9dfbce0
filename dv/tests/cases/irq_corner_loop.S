/*
 * irq_corner_loop: the requirements' corner case "an interrupt on the last instruction of a
 * loop body while the loop buffer refills after a mispredict inside it". A hardware loop of 20
 * iterations has a conditional branch inside its body whose direction alternates every
 * iteration (the predictor keeps missing it, so the body is fetched again after each
 * mispredict). Before each of 64 runs the program asks for a pin pulse 16 + d cycles later, so
 * the request meets every instruction of the body in some run; the handler counts the entries
 * whose return PC is the loop start (the interrupt point was right after the last instruction
 * of the body, with the back edge taken) and the program fails if there is none. Every run must
 * still do exactly 20 iterations with the right sums (the loop state is saved by the entry,
 * the handler starts with the loops inactive and the return restores them).
 */
#include "od_irq.h"

#define SRC  8
#define RUNS 64

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC, h_loop
  vtab_use vtab
  irq_expect RUNS
  irq_src SRC, 5, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE
  li s2, 0
run:
  li s9, 0
  li s5, 0
  li s10, 0
  li t6, (0xA << 28) | ((SRC | (16 << 7)) << 8) | IRQC_PULSE
  slli t0, s2, 15
  add t6, t6, t0
  csrw mscratch, t6
  lpsetupi 0, 20, 2f
  .globl loop_start
loop_start:
  xori s10, s10, 1
  beqz s10, 1f
  addi s9, s9, 1
1:
  addi s9, s9, 2
  add s4, s4, s9
  addi s5, s5, 1
2:
  check_eq s5, 20, 10
  check_eq s9, 50, 11
  li s3, 400
3:
  lw s4, 0(s1)
  addi t0, s2, 1
  beq s4, t0, 4f
  addi s3, s3, -1
  bnez s3, 3b
  OD_FAIL(12)
4:
  addi s2, s2, 1
  li t0, RUNS
  blt s2, t0, run
  lw s4, 4(s1)
  check_ne s4, 0, 13
  /* the handler ran with the loops inactive */
  lw s4, 8(s1)
  check_eq s4, 0, 14
  irq_off
  OD_PASS

  .balign 8
h_loop:
  la t2, state
  lw t0, 0(t2)
  addi t0, t0, 1
  sw t0, 0(t2)
  csrr t0, mepc
  la t1, loop_start
  bne t0, t1, 1f
  lw t0, 4(t2)
  addi t0, t0, 1
  sw t0, 4(t2)
1:
  csrr t0, CSR_LP0COUNT
  beqz t0, 2f
  sw t0, 8(t2)
2:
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
