/*
 * pmp_irq: interrupts taken in user mode under a PMP configuration that denies user mode the
 * handlers' code (doc/pmp.rst, Privilege, fetch privilege rule; doc/trap.rst, Interrupt entry
 * and return). Entry 0 (NAPOT 64 bytes, R X) covers the user block only: no other entry
 * matches the handlers, the main program or the data, so user mode may fetch none of them and
 * machine mode all. Entry 1, locked NAPOT 512 bytes without permissions, covers the vector
 * table: a machine-mode load of it takes a load access fault, while the vector read of every
 * interrupt entry still finds its handler (the vector read is not checked).
 * The user block spins on registers while an external level source (raised twice) and an edge
 * source interrupt it; the handlers run in machine mode (they read mstatus, legal in machine
 * mode only), count in s3 (and in s4 the entries whose MPP is U), store a count in memory and
 * return into the user block, which is fetched as user mode again. The user block's ECALL
 * returns to the main program, which checks the counts and that a user-mode fetch of a handler
 * faults (instruction access fault, mtval = the handler address). Expected values by hand.
 */
#include "od_irq.h"
  .option norvc

#define SRC_LVL   3
#define SRC_EDGE  5
#define P_LVL     5
#define P_EDGE    7

/* s11: what od_trap_other expects: 1 a load access fault (skip the load), 2 an instruction
   access fault of a user-mode fetch, 0 nothing but the user block's ECALL */

  .text
  .globl main
main:
  la s1, counts
  li s3, 0
  li s4, 0
  li s10, 0
  li s11, 0
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC_LVL, h_level
  vtab_set vtab, SRC_EDGE, h_edge
  vtab_use vtab
  irq_expect 3
  irq_src SRC_LVL, P_LVL, 0
  irq_src SRC_EDGE, P_EDGE, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE

  /* entry 0: NAPOT 64 bytes over the user block, R X; entry 1: locked NAPOT 512 bytes over the
     vector table, no permission */
  la t0, user_code
  srli t0, t0, 2
  ori t0, t0, (64 >> 3) - 1
  csrw pmpaddr0, t0
  la t0, vtab
  srli t0, t0, 2
  ori t0, t0, (512 >> 3) - 1
  csrw pmpaddr1, t0
  li t0, (0x80 | 0x18) << 8 | 0x18 | 0x04 | 0x01
  csrw pmpcfg0, t0

  /* machine mode may not read the locked vector table */
  li s11, 1
  la t0, vtab
  lw t1, 0(t0)
  li s11, 0
  li t1, EXC_LOAD_ACCESS
  beq s10, t1, 1f
  OD_FAIL(10)
1:
  check_eq_addr s9, vtab, 11

  /* user mode: the level source 60 cycles after this command, the edge source after 400 */
  irq_raise SRC_LVL, 60
  irq_pulse SRC_EDGE, 400
  la t0, user_code
  csrw mepc, t0
  li t0, (3 << OD_MSTATUS_MPP_SHIFT)
  csrc mstatus, t0
  li t0, OD_MSTATUS_MPIE
  csrs mstatus, t0
  mret

user_return:
  /* back in machine mode through the ECALL of the user block */
  li t0, OD_SSCTL_EXC
  csrc CSR_ODSSCTL, t0
  check_eq s3, 3, 12
  check_ne s4, 0, 13
  lw t0, 0(s1)
  check_eq t0, 2, 14
  lw t0, 4(s1)
  check_eq t0, 1, 15

  /* a user-mode fetch of a handler faults */
  li s11, 2
  la t0, h_edge
  csrw mepc, t0
  li t0, (3 << OD_MSTATUS_MPP_SHIFT)
  csrc mstatus, t0
  mret
user_denied:
  li t0, OD_SSCTL_EXC
  csrc CSR_ODSSCTL, t0
  li t1, EXC_INSTR_ACCESS
  beq s10, t1, 2f
  OD_FAIL(16)
2:
  check_eq_addr s9, h_edge, 17
  irq_off
  OD_PASS

  /* ---- user block: the only code user mode may fetch -------------------------------------- */
  .balign 64
user_code:
  li s2, 8000
3:
  li t0, 3
  bge s3, t0, 4f
  addi s2, s2, -1
  bnez s2, 3b
4:
  ecall
user_end:

  /* ---- handlers (machine mode only) ------------------------------------------------------- */
  .balign 8
h_level:
  hsave
  csrr t0, mstatus
  srli t1, t0, OD_MSTATUS_MPP_SHIFT
  andi t1, t1, 3
  bnez t1, 1f
  addi s4, s4, 1
1:
  addi s3, s3, 1
  lw t0, 0(s1)
  addi t0, t0, 1
  sw t0, 0(s1)
  irq_lower SRC_LVL, 0
  /* wait until the controller no longer sees the level (CTRL pending bit) */
  li t5, PERIPH + OD_IRQ_CTRL(SRC_LVL)
2:
  lw t0, 0(t5)
  li t1, OD_IRQ_CTRL_PENDING
  and t0, t0, t1
  bnez t0, 2b
  /* the first entry raises the level again */
  lw t0, 0(s1)
  li t1, 1
  bne t0, t1, 3f
  irq_raise SRC_LVL, 80
3:
  hrestore
  mret

  .balign 8
h_edge:
  hsave
  csrr t0, mstatus
  srli t1, t0, OD_MSTATUS_MPP_SHIFT
  andi t1, t1, 3
  bnez t1, 1f
  addi s4, s4, 1
1:
  addi s3, s3, 1
  lw t0, 4(s1)
  addi t0, t0, 1
  sw t0, 4(s1)
  hrestore
  mret

  .balign 8
h_unexpected:
  OD_FAIL(60)

  /* exceptions: the expected ones of s11, the user block's ECALL; anything else fails */
  .globl od_trap_other
od_trap_other:
  csrr s10, mcause
  csrr s9, mtval
  li t6, 1
  bne s11, t6, 1f
  li t6, EXC_LOAD_ACCESS
  bne s10, t6, 9f
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret
1:
  li t6, 2
  bne s11, t6, 2f
  j user_denied
2:
  li t6, EXC_ECALL_U
  bne s10, t6, 9f
  j user_return
9:
  OD_FAIL(61)

  IRQ_VTAB vtab, h_unexpected

  .bss
  .balign 4
counts:
  .space 16
