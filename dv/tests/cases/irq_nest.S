/*
 * irq_nest: nesting past the shadow-stack depth (doc/trap.rst, Architectural rules and Shadow
 * stack). Edge sources with priorities 1, 2, ... are triggered by software: the handler of
 * level k sets its static flags to k, triggers the source of level k + 1 and waits until that
 * handler is done, then checks that odlevel and the static flags are its own again
 * (restored by the return, through the hardware entry or through a spilled one). Run 1 nests to
 * depth + 1 (one overflow trap: od_ss_spill moves the oldest entry to software, the interrupt is
 * taken again; one underflow on the way back: od_ss_fill brings it back and the MRET pops), run
 * 2 to depth + 2 (two of each). Both use the shipped handlers (sw/od_ss_handlers.S) through
 * od_ss_trap_vector. The program checks the order of the entries, every level's state after its
 * nested handler returned, the main program's flags, and that the hardware and software stacks
 * are empty at the end (odssctl count and spilled count 0).
 */
#include "od_irq.h"

#ifdef OD_CFG_sensor
#define BASE_ID 4
#else
#define BASE_ID 24
#endif
#define KMAX_MAX (IRQ_DEPTH + 2)

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  .irp k, 1, 2, 3, 4, 5, 6
  vtab_set vtab, BASE_ID + \k - 1, h_nest
  irq_src BASE_ID + \k - 1, \k, OD_IRQ_CTRL_EDGE
  .endr
  vtab_use vtab
  irq_expect (2 * IRQ_DEPTH + 3)
  irq_on OD_MIE_MEIE
  li t0, 0x5a
  csrw CSR_ODFLAGS, t0

  li s2, IRQ_DEPTH + 1
  call run_nest
  li s2, IRQ_DEPTH + 2
  call run_nest

  csrr s3, CSR_ODFLAGS
  andi s3, s3, 0xff
  check_eq s3, 0x5a, 30
  irq_off
  OD_PASS

  /* one run nesting to s2 levels */
run_nest:
  sw s2, 0(s1)                 /* kmax */
  sw zero, 4(s1)               /* number of logged entries */
  .irp k, 1, 2, 3, 4, 5, 6, 7
  sw zero, (8 + 4 * \k)(s1)    /* done[k] */
  .endr
  irq_pend BASE_ID
  /* wait until level 1 is done */
  li s3, 20000
1:
  lw s4, 12(s1)
  bnez s4, 2f
  addi s3, s3, -1
  bnez s3, 1b
  OD_FAIL(10)
2:
  /* entries logged in order 1..kmax */
  lw s4, 4(s1)
  bne s4, s2, fail11
  li s5, 1
  addi s6, s1, 40
3:
  lw s7, 0(s6)
  bne s7, s5, fail12
  addi s6, s6, 4
  addi s5, s5, 1
  ble s5, s2, 3b
  /* hardware and software stacks empty */
  csrr s4, CSR_ODSSCTL
  li t0, 0xFF0F
  and s4, s4, t0
  bnez s4, fail13
  lw s4, 8(s1)                 /* a handler's check failed */
  bnez s4, fail14
  ret
fail11:
  OD_FAIL(11)
fail12:
  OD_FAIL(12)
fail13:
  OD_FAIL(13)
fail14:
  OD_FAIL(14)

  /* handler of every level; the level k = ID - BASE_ID + 1 */
  .balign 8
h_nest:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  irq_id t0
  addi t1, t0, 1 - BASE_ID
  csrr t2, CSR_ODLEVEL
  bne t2, t1, n_bad
  csrw CSR_ODFLAGS, t1
  /* log k */
  la t2, state
  lw t3, 4(t2)
  addi t3, t3, 1
  sw t3, 4(t2)
  slli t3, t3, 2
  add t3, t3, t2
  sw t1, 36(t3)
  lw t3, 0(t2)
  bge t1, t3, n_leaf
  /* trigger level k + 1: PEND[(id + 1) / 32] = 1 << ((id + 1) % 32) */
  addi t0, t0, 1
  srli t2, t0, 5
  slli t2, t2, 2
  li t5, PERIPH + OD_IRQ_PEND(0)
  add t5, t5, t2
  andi t2, t0, 31
  li t3, 1
  sll t3, t3, t2
  sw t3, 0(t5)
  /* wait for done[k + 1] */
  la t2, state
  slli t3, t1, 2
  add t2, t2, t3
1:
  lw t3, 12(t2)
  beqz t3, 1b
  /* own state again (mcause is not: an overflow trap at this level wrote it, and the entry
     taken after the spill saved that value) */
  csrr t2, CSR_ODLEVEL
  bne t2, t1, n_bad
  csrr t2, CSR_ODFLAGS
  andi t2, t2, 0xff
  bne t2, t1, n_bad
n_leaf:
  la t2, state
  slli t3, t1, 2
  add t2, t2, t3
  li t3, 1
  sw t3, 8(t2)
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  lw t3, 12(sp)
  addi sp, sp, 16
  mret
n_bad:
  la t2, state
  li t3, 1
  sw t3, 8(t2)
  j n_leaf

  .balign 8
h_unexpected:
  OD_FAIL(60)

  .globl od_trap_other
od_trap_other:
  OD_FAIL(61)

  IRQ_VTAB vtab, h_unexpected

  /* state: [0] kmax, [4] entries logged, [8] error, [12 + 4(k-1)] done[k] (k = 1..7),
     [40 + 4(i-1)] log[i] */
  .bss
  .balign 4
state:
  .space 80
