/*
 * irq_chain_late: late arrival and tail chaining (doc/trap.rst, The trap sequencer; doc/irq.rst,
 * Entry, late arrival and tail-chaining).
 * 1. Late arrival: the bench pulses a low-priority pin X (priority 3) and, 1 to 6 cycles later,
 *    a high-priority pin Y (priority 9) (command PAIR). When Y's request arrives before the
 *    vector word of X is read, the entry is redirected to Y and X follows by a tail chain at
 *    Y's return (the test needs at least one late arrival, counted by the monitor); otherwise X
 *    is entered and Y preempts it. Either way each handler runs once per trial (counted).
 * 2. Tail chain: X's handler triggers Z (priority 2, below X, above level 0); Z must not preempt
 *    and is entered by the MRET of X without a pop (the monitor counts chains and measures the
 *    chained handler's first instruction in D from the MRET).
 * 3. No chain above the threshold: with odthresh = 2, Z stays pending at X's return; it is
 *    entered when the program lowers the threshold.
 */
#include "od_irq.h"

#define SRC_X  20
#define SRC_Y  21
#define SRC_Z  22
#ifdef OD_CFG_sensor
#undef SRC_X
#undef SRC_Y
#undef SRC_Z
#define SRC_X  12
#define SRC_Y  13
#define SRC_Z  14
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
  la s1, counts
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC_X, h_x
  vtab_set vtab, SRC_Y, h_y
  vtab_set vtab, SRC_Z, h_z
  vtab_use vtab
  irq_expect 9
  irq_src SRC_X, 3, OD_IRQ_CTRL_EDGE
  irq_src SRC_Y, 9, OD_IRQ_CTRL_EDGE
  irq_src SRC_Z, 2, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE

  /* 1: late arrival, gaps of 1 to 6 cycles */
  .irp gap, 1, 2, 3, 4, 5, 6
  sw zero, 12(s1)               /* no Z from X's handler in this part */
  irq_pair SRC_X, SRC_Y, \gap
  wait_cnt 0, \gap, 10
  wait_cnt 4, \gap, 11
  .endr

  /* 2: tail chain into Z */
  li t0, 1
  sw t0, 12(s1)
  irq_pulse SRC_X, 30
  wait_cnt 8, 1, 12
  lw s3, 0(s1)
  check_eq s3, 7, 13

  /* 3: Z not above the threshold: no chain, entered when the threshold drops */
  li t0, 2
  csrw CSR_ODTHRESH, t0
  li t0, 1
  sw t0, 12(s1)
  irq_pulse SRC_X, 30
  wait_cnt 0, 8, 14
  li s2, 60
1:
  addi s2, s2, -1
  bnez s2, 1b
  lw s3, 8(s1)
  check_eq s3, 1, 15
  csrw CSR_ODTHRESH, zero
  wait_cnt 8, 2, 16
  irq_off
  OD_PASS

  /* X: count; optionally trigger Z (lower priority: no preemption, a chain at the MRET) */
  .balign 8
h_x:
  hsave
  la t2, counts
  lw t0, 0(t2)
  addi t0, t0, 1
  sw t0, 0(t2)
  lw t0, 12(t2)
  beqz t0, 2f
  sw zero, 12(t2)
  lw t3, 8(t2)
  irq_pend SRC_Z
  li t4, 30
1:
  lw t0, 8(t2)
  bne t0, t3, x_bad
  addi t4, t4, -1
  bnez t4, 1b
2:
  hrestore
  mret
x_bad:
  OD_FAIL(20)

  /* Y: must run while X has not been entered more often than Y */
  .balign 8
h_y:
  hsave
  la t2, counts
  lw t0, 4(t2)
  addi t0, t0, 1
  sw t0, 4(t2)
  csrr t0, CSR_ODLEVEL
  li t1, 9
  beq t0, t1, 1f
  OD_FAIL(21)
1:
  hrestore
  mret

  .balign 8
h_z:
  hsave
  csrr t0, CSR_ODLEVEL
  li t1, 2
  beq t0, t1, 1f
  OD_FAIL(22)
1:
  la t2, counts
  lw t0, 8(t2)
  addi t0, t0, 1
  sw t0, 8(t2)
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
