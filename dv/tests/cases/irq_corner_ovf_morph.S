/*
 * irq_corner_ovf_morph: the requirements' corner case "shadow-stack overflow while morphing
 * raises a pending source". The main program runs at odlevel 1; a source M of base priority 1
 * is made pending first and morphs up one level every 200 cycles (limit 15) while handlers of
 * priorities 2 .. depth + 1 (software-triggered edge sources) nest on top of each other and fill
 * the shadow stack. The deepest handler waits. When M's effective priority passes the level of
 * the deepest handler, M is taken with the stack full: the overflow trap (mcause 24, mtval M;
 * the retire record carries the overflow mark with M's ID, which the reference model checks)
 * runs the shipped spill handler, M is taken again (still pending, unclaimed, its priority
 * still rising) and its handler runs at the level it had at that take. Then everything unwinds
 * through the underflow and the fill. The program checks that M ran while the deepest handler
 * waited, at a level above the deepest one, and that both stacks are empty at the end; the test
 * needs at least one overflow and one underflow.
 */
#include "od_irq.h"

#ifdef OD_CFG_sensor
#define BASE_ID 4
#define SRC_M   10
#else
#define BASE_ID 24
#define SRC_M   40
#endif

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  .irp k, 1, 2, 3, 4
  vtab_set vtab, BASE_ID + \k - 1, h_lvl
  irq_src BASE_ID + \k - 1, \k + 1, OD_IRQ_CTRL_EDGE
  .endr
  vtab_set vtab, SRC_M, h_m
  vtab_use vtab
  irq_expect (IRQ_DEPTH + 1)
  irq_on OD_MIE_MEIE
  /* M waits behind odlevel = 1 and rises one level every 200 cycles, slower than the nesting
     (a few tens of cycles per level), so it passes the deepest level with the stack full */
  li t0, 1
  csrw CSR_ODLEVEL, t0
  preg_wr OD_IRQ_MINT(SRC_M), 200
  irq_src SRC_M, 1, (OD_IRQ_CTRL_EDGE | OD_IRQ_CTRL_MEN | OD_IRQ_CTRL_MLIM(15))
  irq_pend SRC_M
  irq_pend BASE_ID
  li s3, 40000
1:
  lw s4, 4(s1)                 /* level 1 done */
  bnez s4, 2f
  addi s3, s3, -1
  bnez s3, 1b
  OD_FAIL(10)
2:
  lw s4, 0(s1)                 /* M ran, at a level above the deepest handler */
  li t0, IRQ_DEPTH + 2
  blt s4, t0, fail11
  lw s4, 40(s1)                /* M ran while the deepest handler waited */
  check_eq s4, 1, 12
  csrr s4, CSR_ODSSCTL
  li t0, 0xFF0F
  and s4, s4, t0
  check_eq s4, 0, 13
  csrw CSR_ODLEVEL, zero
  irq_off
  OD_PASS
fail11:
  OD_FAIL(11)

  /* level k = ID - BASE_ID + 1 runs at priority k + 1; the deepest (k = depth) waits for M */
  .balign 8
h_lvl:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  irq_id t0
  addi t1, t0, 1 - BASE_ID
  la t2, state
  li t3, IRQ_DEPTH
  bge t1, t3, 3f
  /* trigger level k + 1 and wait for it */
  addi t0, t0, 1
  li t5, PERIPH + OD_IRQ_PEND(0)
  srli t3, t0, 5
  slli t3, t3, 2
  add t5, t5, t3
  andi t3, t0, 31
  li t0, 1
  sll t0, t0, t3
  sw t0, 0(t5)
  slli t3, t1, 2
  add t2, t2, t3
1:
  lw t3, 4(t2)
  beqz t3, 1b
  j 4f
3:
  /* deepest: wait until M has run */
  lw t3, 0(t2)
  beqz t3, 3b
  li t3, 1
  sw t3, 40(t2)
4:
  la t2, state
  slli t3, t1, 2
  add t2, t2, t3
  li t3, 1
  sw t3, 0(t2)                 /* done[k] at 4k */
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  lw t3, 12(sp)
  addi sp, sp, 16
  mret

  /* M: record the level it runs at */
  .balign 8
h_m:
  addi sp, sp, -8
  sw t0, 0(sp)
  sw t2, 4(sp)
  la t2, state
  csrr t0, CSR_ODLEVEL
  sw t0, 0(t2)
  lw t0, 0(sp)
  lw t2, 4(sp)
  addi sp, sp, 8
  mret

  .balign 8
h_unexpected:
  OD_FAIL(60)

  .globl od_trap_other
od_trap_other:
  OD_FAIL(61)

  IRQ_VTAB vtab, h_unexpected

  /* state: [0] level M ran at (0: not yet), [4k] done[k], [40] M ran while the deepest waited */
  .bss
  .balign 4
state:
  .space 48
