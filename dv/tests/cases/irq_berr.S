/*
 * irq_berr: AXI errors on the master port (doc/biu.rst; doc/irq.rst, Bus-error capture). The
 * test bench answers every burst into [0x8000_1000, 0x8000_2000) with SLVERR
 * (+irq_axi_err=80001000:1000).
 * 1. A load from the error region is a precise load access fault: mcause 5, mtval the address,
 *    mepc the load; the handler skips it.
 * 2. A store to the error region is imprecise: the program goes on, the bus-error source (ID N,
 *    external class) becomes pending and its handler reads BERRST (pending) and BERRADDR (the
 *    store's address), clears BERRST and returns.
 * 3. With mstatus.MIE clear, two stores to the region: BERRST shows pending and overflow,
 *    BERRADDR the first address; the entry follows when MIE is set, the handler clears both.
 * A store and a load to a good AXI address check the path without errors.
 */
#include "od_irq.h"

#define AXI_OK   0x80000000
#define AXI_ERR  0x80001000
#define P_BERR   6

.macro wait_cnt idx, n, code
  li s2, 4000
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
  vtab_set vtab, IRQ_BERR, h_berr
  vtab_use vtab
  irq_expect 2
  irq_src IRQ_BERR, P_BERR, 0
  irq_on OD_MIE_MEIE

  /* good AXI store and load */
  li s5, AXI_OK
  li s6, 0x1234abcd
  sw s6, 0(s5)
  fence
  lw s7, 0(s5)
  check_eq s7, 0x1234abcd, 10

  /* 1: precise load fault */
  li s5, AXI_ERR + 0x40
  la s9, load_pc
load_pc:
  lw s7, 0(s5)
  lw s3, 8(s1)
  check_eq s3, 1, 11

  /* 2: imprecise store error */
  li s5, AXI_ERR + 0x80
  sw s6, 0(s5)
  wait_cnt 0, 1, 12
  lw s3, 4(s1)
  check_eq s3, 1, 13

  /* 3: two errors while masked: pending and overflow, the first address kept */
  csrci mstatus, 8
  li s5, AXI_ERR + 0x100
  sw s6, 0(s5)
  sw s6, 8(s5)
  fence
  li s2, 400
1:
  addi s2, s2, -1
  bnez s2, 1b
  preg_rd s3, OD_IRQ_BERRST
  check_eq s3, 3, 14
  preg_rd s3, OD_IRQ_BERRADDR
  li t0, AXI_ERR + 0x100
  bne s3, t0, fail15
  csrsi mstatus, 8
  wait_cnt 0, 2, 16
  preg_rd s3, OD_IRQ_BERRST
  check_eq s3, 0, 17
  irq_off
  OD_PASS
fail15:
  OD_FAIL(15)

  .balign 8
h_berr:
  csrr t0, mcause
  li t1, OD_MCAUSE_INTR | (OD_IRQ_CAUSE_BASE + IRQ_BERR)
  beq t0, t1, 1f
  OD_FAIL(20)
1:
  preg_rd t0, OD_IRQ_BERRST
  andi t1, t0, 1
  check_ne t1, 0, 21
  la t2, counts
  lw t1, 0(t2)
  bnez t1, 2f
  /* first entry: one error at AXI_ERR + 0x80 */
  check_eq t0, 1, 22
  preg_rd t0, OD_IRQ_BERRADDR
  li t1, AXI_ERR + 0x80
  beq t0, t1, 3f
  OD_FAIL(23)
2:
  check_eq t0, 3, 24
3:
  la t2, counts
  lw t0, 4(t2)
  addi t0, t0, 1
  sw t0, 4(t2)
  preg_wr OD_IRQ_BERRST, 3
  /* the pending bit must read clear before the return (no re-entry) */
  preg_rd t0, OD_IRQ_BERRST
  check_eq t0, 0, 25
  la t2, counts
  lw t0, 0(t2)
  addi t0, t0, 1
  sw t0, 0(t2)
  mret

  .balign 8
h_unexpected:
  OD_FAIL(60)

  /* exceptions: the load access fault of step 1, anything else fails */
  .globl od_trap_other
od_trap_other:
  csrr t0, mcause
  check_eq t0, EXC_LOAD_ACCESS, 30
  csrr t0, mtval
  li t1, AXI_ERR + 0x40
  beq t0, t1, 1f
  OD_FAIL(31)
1:
  csrr t0, mepc
  beq t0, s9, 2f
  OD_FAIL(32)
2:
  addi t0, t0, 4
  csrw mepc, t0
  la t2, counts
  lw t0, 8(t2)
  addi t0, t0, 1
  sw t0, 8(t2)
  mret

  IRQ_VTAB vtab, h_unexpected

  .bss
  .balign 4
counts:
  .space 16
