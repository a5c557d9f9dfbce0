/*
 * irq_basic: entry and return for every source class (doc/trap.rst, Interrupt entry and
 * return; doc/irq.rst, Sources and IDs): an external level source (held until the handler has
 * the pin dropped), an external edge source (a pulse), the machine timer (MTIMECMP a little
 * ahead of MTIME) and the software interrupt (MSIP), then the external level source again while
 * the program runs in user mode. Each handler checks mcause (bit 31, code 16 + ID), odlevel (the
 * source's priority) and the in-service bit, and counts; the level handler also checks
 * mstatus.MPP (M, then U for the entry from user mode) and MPIE. The main program waits for
 * each count with a time-out. The latency of every entry and return is measured by
 * the test bench (od_irq_monitor) against the bounds of the specification.
 */
#include "od_irq.h"

#define SRC_LVL   3
#define SRC_EDGE  5
#define P_LVL     5
#define P_EDGE    7
#define P_TIMER   3
#define P_SOFT    2

/* wait until counter idx reaches n, else fail with code */
.macro wait_cnt idx, n, code
  li s2, 3000
1:
  lw s3, (4 * \idx)(s1)
  li s4, \n
  bge s3, s4, 2f
  addi s2, s2, -1
  bnez s2, 1b
  OD_FAIL(\code)
2:
.endm

/* handler prologue: check mcause and odlevel */
.macro h_check id, prio, code
  csrr t0, mcause
  li t1, OD_MCAUSE_INTR | (OD_IRQ_CAUSE_BASE + (\id))
  beq t0, t1, 1f
  OD_FAIL(\code)
1:
  csrr t0, CSR_ODLEVEL
  li t1, \prio
  beq t0, t1, 2f
  OD_FAIL((\code) + 1)
2:
  li t5, PERIPH + OD_IRQ_INSERV((\id) >> 5)
  lw t0, 0(t5)
  srli t0, t0, ((\id) & 31)
  andi t0, t0, 1
  bnez t0, 3f
  OD_FAIL((\code) + 2)
3:
.endm

.macro h_count idx
  la t2, counts
  lw t0, (4 * \idx)(t2)
  addi t0, t0, 1
  sw t0, (4 * \idx)(t2)
.endm

  .text
  .globl main
main:
  la s1, counts
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC_LVL, h_level
  vtab_set vtab, SRC_EDGE, h_edge
  vtab_set vtab, IRQ_TIMER, h_timer
  vtab_set vtab, IRQ_SOFT, h_soft
  vtab_use vtab
  irq_expect 5
  irq_src SRC_LVL, P_LVL, 0
  irq_src SRC_EDGE, P_EDGE, OD_IRQ_CTRL_EDGE
  irq_src IRQ_TIMER, P_TIMER, 0
  irq_src IRQ_SOFT, P_SOFT, 0
  irq_on (OD_MIE_MEIE | OD_MIE_MTIE | OD_MIE_MSIE)

  /* external level source, held until the handler lowers the pin */
  irq_raise SRC_LVL, 20
  wait_cnt 0, 1, 10
  /* external edge source: a pulse */
  irq_pulse SRC_EDGE, 20
  wait_cnt 1, 1, 11
  /* machine timer: compare 300 cycles ahead */
  preg_rd s5, OD_IRQ_MTIME_LO
  preg_rd s6, OD_IRQ_MTIME_HI
  addi s7, s5, 300
  sltu s8, s7, s5
  add s6, s6, s8
  preg_wr OD_IRQ_MTIMECMP_HI, 0xFFFFFFFF
  li t5, PERIPH + OD_IRQ_MTIMECMP_LO
  sw s7, 0(t5)
  li t5, PERIPH + OD_IRQ_MTIMECMP_HI
  sw s6, 0(t5)
  wait_cnt 2, 1, 12
  /* software interrupt */
  preg_wr OD_IRQ_MSIP, 1
  wait_cnt 3, 1, 13

  /* external level source taken in user mode; PMP entry 0: NAPOT over the whole address space,
     R W X, so that user mode may run (no matching entry denies user mode, doc/pmp.rst) */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  irq_raise SRC_LVL, 60
  la t0, user_code
  csrw mepc, t0
  li t0, (3 << OD_MSTATUS_MPP_SHIFT)
  csrc mstatus, t0
  li t0, OD_MSTATUS_MPIE
  csrs mstatus, t0
  mret
user_return:
  /* back in machine mode through the ECALL of the user code */
  li t0, OD_SSCTL_EXC
  csrc CSR_ODSSCTL, t0
  lw s3, 16(s1)
  check_eq s3, 1, 14
  lw s3, 0(s1)
  check_eq s3, 2, 15
  irq_off
  OD_PASS

  /* user code: wait for the handler's count, then ECALL */
user_code:
  la s1, counts
  li s2, 3000
1:
  lw s3, 0(s1)
  li s4, 2
  beq s3, s4, 2f
  addi s2, s2, -1
  bnez s2, 1b
2:
  ecall

  /* ---- handlers ---------------------------------------------------------------------- */
  .balign 8
h_level:
  h_check SRC_LVL, P_LVL, 20
  csrr t0, mstatus
  srli t3, t0, OD_MSTATUS_MPP_SHIFT
  andi t3, t3, 3
  la t2, counts
  lw t4, 0(t2)
  beqz t4, 1f
  /* second entry: taken in user mode, MPP = U */
  check_eq t3, 0, 23
  h_count 4
  j 2f
1:
  check_eq t3, 3, 24
2:
  csrr t0, mstatus
  andi t0, t0, OD_MSTATUS_MPIE
  check_ne t0, 0, 25
  h_count 0
  irq_lower SRC_LVL, 0
  /* wait until the controller no longer sees the level (CTRL pending bit) */
  li t5, PERIPH + OD_IRQ_CTRL(SRC_LVL)
3:
  lw t0, 0(t5)
  li t1, OD_IRQ_CTRL_PENDING
  and t0, t0, t1
  bnez t0, 3b
  mret

  .balign 8
h_edge:
  h_check SRC_EDGE, P_EDGE, 30
  h_count 1
  mret

  .balign 8
h_timer:
  h_check IRQ_TIMER, P_TIMER, 40
  preg_wr OD_IRQ_MTIMECMP_HI, 0xFFFFFFFF
  h_count 2
  mret

  .balign 8
h_soft:
  h_check IRQ_SOFT, P_SOFT, 50
  preg_wr OD_IRQ_MSIP, 0
  h_count 3
  mret

  .balign 8
h_unexpected:
  OD_FAIL(60)

  /* exceptions: ECALL from user mode returns to the main program, anything else fails */
  .globl od_trap_other
od_trap_other:
  csrr t0, mcause
  li t1, EXC_ECALL_U
  bne t0, t1, 1f
  j user_return
1:
  OD_FAIL(61)

  IRQ_VTAB vtab, h_unexpected

  .bss
  .balign 4
counts:
  .space 32
