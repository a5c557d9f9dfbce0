/*
 * irq_preempt: preemption for every pair of levels (doc/trap.rst, Architectural rules: a
 * request above odlevel preempts after the handler's first instruction has committed). Two edge
 * sources, A and B, triggered by software (PEND). For every pair 1 <= L < P <= 15: A has
 * priority L, B priority P; the main program triggers A, A's handler (odlevel L) triggers B,
 * and B must preempt it: B's handler runs at odlevel P, returns into A, and A sees B's count
 * change. For P = L and P = L - 1, B must not preempt: A sees no change during a spin of 40
 * loads, and B is taken when A returns (a tail chain: B is above the level A returns to).
 * Every entry, return and chain is measured by the test bench; the coverage of od_irq_coverage
 * records every pair (cg_irq_pair).
 */
#include "od_irq.h"

#define SRC_A  10
#define SRC_B  11

  .text
  .globl main
main:
  la s1, counts
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC_A, h_a
  vtab_set vtab, SRC_B, h_b
  vtab_use vtab
  irq_expect 200
  irq_on OD_MIE_MEIE
  li s2, 1                     /* L */
loop_l:
  addi s3, s2, -1              /* P from L - 1 (non-preempting cases first) */
  bnez s3, loop_p
  addi s3, s3, 1               /* L = 1: P = L - 1 = 0 would never be taken */
loop_p:
  /* CTRL[A] = EN | EDGE | L << 4, CTRL[B] = EN | EDGE | P << 4 */
  li t5, PERIPH + OD_IRQ_CTRL(SRC_A)
  slli t0, s2, 4
  ori t0, t0, 3
  sw t0, 0(t5)
  li t5, PERIPH + OD_IRQ_CTRL(SRC_B)
  slli t0, s3, 4
  ori t0, t0, 3
  sw t0, 0(t5)
  lw s4, 4(s1)                 /* B's count before */
  lw s5, 0(s1)                 /* A's count before */
  irq_pend SRC_A
  /* wait for B (nested or chained) */
  li s6, 2000
1:
  lw s7, 4(s1)
  bne s7, s4, 2f
  addi s6, s6, -1
  bnez s6, 1b
  OD_FAIL(10)
2:
  lw s7, 0(s1)
  addi s5, s5, 1
  beq s7, s5, 3f
  OD_FAIL(11)
3:
  lw s7, 8(s1)                 /* a handler found a wrong outcome */
  check_eq s7, 0, 12
  addi s3, s3, 1
  li t0, 16
  blt s3, t0, loop_p
  addi s2, s2, 1
  li t0, 16
  blt s2, t0, loop_l
  irq_off
  OD_PASS

  /* A: odlevel = L; trigger B and watch for preemption. Uses t0, t2..t6; B uses t0, t1 only. */
  .balign 8
h_a:
  hsave
  la t2, counts
  lw t0, 0(t2)
  addi t0, t0, 1
  sw t0, 0(t2)
  csrr t0, CSR_ODLEVEL
  bne t0, s2, a_bad
  lw t3, 4(t2)
  irq_pend SRC_B
  li t4, 40
1:
  lw t0, 4(t2)
  bne t0, t3, a_got
  addi t4, t4, -1
  bnez t4, 1b
  /* no preemption: right only when P <= L */
  bgt s3, s2, a_bad
  hrestore
  mret
a_got:
  ble s3, s2, a_bad
  /* back at level L after B returned */
  csrr t0, CSR_ODLEVEL
  bne t0, s2, a_bad
  hrestore
  mret
a_bad:
  li t0, 1
  sw t0, 8(t2)
  hrestore
  mret

  /* B: odlevel = P, mcause names B */
  .balign 8
h_b:
  hsave
  csrr t0, CSR_ODLEVEL
  bne t0, s3, 1f
  csrr t0, mcause
  li t1, OD_MCAUSE_INTR | (OD_IRQ_CAUSE_BASE + SRC_B)
  bne t0, t1, 1f
  la t1, counts
  lw t0, 4(t1)
  addi t0, t0, 1
  sw t0, 4(t1)
  hrestore
  mret
1:
  la t1, counts
  li t0, 2
  sw t0, 8(t1)
  lw t0, 4(t1)
  addi t0, t0, 1
  sw t0, 4(t1)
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
counts:
  .space 16
