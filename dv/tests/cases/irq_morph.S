/*
 * irq_morph: priority morphing (doc/irq.rst, Per-source state). The controller checker compares
 * the effective priority of every source with the model in every cycle; this program makes the
 * two directions happen and checks what software sees.
 * 1. Up: odlevel = 6; an edge source of priority 2 morphs up one level every 20 cycles toward 9.
 *    It waits (pending, enabled, not in service) and is taken when its effective priority
 *    reaches 7: its handler runs at odlevel 7, between 100 and 160 cycles (MTIME) after the
 *    trigger.
 * 2. Down: mstatus.MIE = 0; a source of priority 9 morphs down every 16 cycles toward 3; the
 *    program polls CTRL[19:16] and must see 9, then lower values, then 3; with MIE set it is
 *    taken at odlevel 3. After the claim the effective priority is the base priority again.
 */
#include "od_irq.h"

#define SRC_UP   30
#define SRC_DN   31
#ifdef OD_CFG_sensor
#undef SRC_UP
#undef SRC_DN
#define SRC_UP   8
#define SRC_DN   9
#endif

.macro wait_cnt off, n, code
  li s2, 3000
1:
  lw s3, \off(s1)
  li s4, \n
  bge s3, s4, 2f
  addi s2, s2, -1
  bnez s2, 1b
  OD_FAIL(\code)
2:
.endm

  .text
  .globl main
main:
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC_UP, h_up
  vtab_set vtab, SRC_DN, h_dn
  vtab_use vtab
  irq_expect 2
  preg_wr OD_IRQ_MINT(SRC_UP), 20
  irq_src SRC_UP, 2, (OD_IRQ_CTRL_EDGE | OD_IRQ_CTRL_MEN | OD_IRQ_CTRL_MLIM(9))
  preg_wr OD_IRQ_MINT(SRC_DN), 16
  irq_src SRC_DN, 9, (OD_IRQ_CTRL_EDGE | OD_IRQ_CTRL_MEN | OD_IRQ_CTRL_MDOWN | \
                      OD_IRQ_CTRL_MLIM(3))
  irq_on OD_MIE_MEIE

  /* 1: up */
  li t0, 6
  csrw CSR_ODLEVEL, t0
  preg_rd s5, OD_IRQ_MTIME_LO
  irq_pend SRC_UP
  wait_cnt 0, 1, 10
  lw s6, 4(s1)                 /* MTIME in the handler */
  sub s6, s6, s5
  li t0, 100
  blt s6, t0, fail11
  li t0, 160
  bgt s6, t0, fail11
  lw s6, 8(s1)
  check_eq s6, 7, 12
  csrw CSR_ODLEVEL, zero

  /* 2: down, observed through the control word */
  csrci mstatus, 8
  irq_pend SRC_DN
  li s7, 9                     /* highest value seen must be 9, then it only falls */
  li s8, 0                     /* number of distinct values seen */
  li s9, 9
  li s2, 2000
1:
  preg_rd s3, OD_IRQ_CTRL(SRC_DN)
  srli s3, s3, OD_IRQ_CTRL_EPRIO_SHIFT
  andi s3, s3, 0xF
  bgt s3, s9, fail13
  beq s3, s9, 2f
  addi s8, s8, 1
  mv s9, s3
2:
  li t0, 3
  beq s3, t0, 3f
  addi s2, s2, -1
  bnez s2, 1b
  OD_FAIL(14)
3:
  li t0, 3
  blt s8, t0, fail15           /* at least three steps seen on the way down */
  csrsi mstatus, 8
  wait_cnt 12, 1, 16
  lw s6, 16(s1)
  check_eq s6, 3, 17
  /* after the claim the effective priority is the base priority again */
  preg_rd s3, OD_IRQ_CTRL(SRC_DN)
  srli s3, s3, OD_IRQ_CTRL_EPRIO_SHIFT
  andi s3, s3, 0xF
  check_eq s3, 9, 18
  irq_off
  OD_PASS
fail11:
  OD_FAIL(11)
fail13:
  OD_FAIL(13)
fail15:
  OD_FAIL(15)

  .balign 8
h_up:
  preg_rd t0, OD_IRQ_MTIME_LO
  la t2, state
  sw t0, 4(t2)
  csrr t0, CSR_ODLEVEL
  sw t0, 8(t2)
  li t0, 1
  sw t0, 0(t2)
  mret

  .balign 8
h_dn:
  la t2, state
  csrr t0, CSR_ODLEVEL
  sw t0, 16(t2)
  li t0, 1
  sw t0, 12(t2)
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
  .space 32
