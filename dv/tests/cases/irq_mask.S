/*
 * irq_mask: what keeps an interrupt from being taken, and WFI (doc/trap.rst, Architectural
 * rules; doc/irq.rst, Arbitration and the candidate). An edge source (priority 4) is made
 * pending by software (PEND) and must not be entered while mstatus.MIE is 0, while mie.MEIE is 0,
 * while odthresh is 4 (the priority must be above it) or while odlevel is 4; each time the
 * program then lifts the mask and the entry must follow. The timer class is masked by mie.MTIE
 * the same way. WFI with MIE set: a pin pulse wakes the core and the handler runs before the
 * instruction after the WFI. WFI with MIE clear: the pulse wakes the core, the program goes on
 * without an entry, mip.MEIP shows the pending source, and the entry follows when MIE is set.
 */
#include "od_irq.h"

#define SRC_SW    7      /* edge source triggered by PEND writes */
#define SRC_PIN   9      /* edge source triggered by the bench */
#define P_SRC     4

/* spin n iterations; the count idx must stay at value */
.macro stay idx, value, n, code
  li s2, \n
1:
  lw s3, (4 * \idx)(s1)
  check_eq s3, \value, \code
  addi s2, s2, -1
  bnez s2, 1b
.endm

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

  .text
  .globl main
main:
  la s1, counts
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC_SW, h_sw
  vtab_set vtab, SRC_PIN, h_pin
  vtab_set vtab, IRQ_TIMER, h_timer
  vtab_use vtab
  irq_expect 7
  irq_src SRC_SW, P_SRC, OD_IRQ_CTRL_EDGE
  irq_src SRC_PIN, P_SRC + 2, OD_IRQ_CTRL_EDGE
  irq_src IRQ_TIMER, P_SRC, 0
  li t0, OD_MIE_MEIE
  csrs mie, t0

  /* mstatus.MIE = 0 */
  irq_pend SRC_SW
  stay 0, 0, 40, 10
  csrsi mstatus, 8
  wait_cnt 0, 1, 11

  /* mie.MEIE = 0 */
  li t0, OD_MIE_MEIE
  csrc mie, t0
  irq_pend SRC_SW
  stay 0, 1, 40, 12
  li t0, OD_MIE_MEIE
  csrs mie, t0
  wait_cnt 0, 2, 13

  /* threshold: priority 4 is not above odthresh = 4 */
  li t0, P_SRC
  csrw CSR_ODTHRESH, t0
  irq_pend SRC_SW
  stay 0, 2, 40, 14
  li t0, P_SRC - 1
  csrw CSR_ODTHRESH, t0
  wait_cnt 0, 3, 15
  csrw CSR_ODTHRESH, zero

  /* level: priority 4 is not above odlevel = 4 */
  li t0, P_SRC
  csrw CSR_ODLEVEL, t0
  irq_pend SRC_SW
  stay 0, 3, 40, 16
  csrw CSR_ODLEVEL, zero
  wait_cnt 0, 4, 17

  /* timer class: mie.MTIE = 0 with the compare reached */
  preg_wr OD_IRQ_MTIMECMP_HI, 0
  preg_wr OD_IRQ_MTIMECMP_LO, 0
  stay 2, 0, 40, 18
  li t0, OD_MIE_MTIE
  csrs mie, t0
  wait_cnt 2, 1, 19

  /* WFI with MIE set: the handler runs before the next instruction */
  irq_pulse SRC_PIN, 40
  wfi
  lw s3, 4(s1)
  check_eq s3, 1, 20

  /* WFI with MIE clear: wake without an entry, then the entry when MIE is set */
  csrci mstatus, 8
  irq_pulse SRC_PIN, 40
  wfi
  lw s3, 4(s1)
  check_eq s3, 1, 21
  csrr s3, mip
  li t0, OD_MIE_MEIE
  and s3, s3, t0
  check_ne s3, 0, 22
  csrsi mstatus, 8
  wait_cnt 1, 2, 23

  irq_off
  OD_PASS

  .balign 8
h_sw:
  la t2, counts
  lw t0, 0(t2)
  addi t0, t0, 1
  sw t0, 0(t2)
  mret

  .balign 8
h_pin:
  la t2, counts
  lw t0, 4(t2)
  addi t0, t0, 1
  sw t0, 4(t2)
  mret

  .balign 8
h_timer:
  preg_wr OD_IRQ_MTIMECMP_HI, 0xFFFFFFFF
  la t2, counts
  lw t0, 8(t2)
  addi t0, t0, 1
  sw t0, 8(t2)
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
