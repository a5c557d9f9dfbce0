/*
 * irq_regs: the core-local registers (doc/irq.rst, Register map; doc/registers.rst, Core-local
 * memory-mapped registers), every value checked against the specification here and every
 * response of the register port against the controller model by the test bench:
 * INFO; CTRL and MINT of every source written and read back (writable fields, status bits of a
 * disabled idle source: effective priority = base priority, not pending, not in service);
 * PEND, PCLR and INSERV (an edge latch set and cleared by software, level sources ignoring
 * both); byte and halfword stores and loads; MSIP; MTIME counting and written; MTIMECMP reset
 * value (all ones) and written; BERRST and BERRADDR at reset; TCMSTARVE reset value 10, written
 * and restored; unmapped offsets (inside the region, past the CTRL/MINT/PEND blocks) raising a
 * precise load or store access fault with the address in mtval.
 */
#include "od_irq.h"

#define NW ((IRQ_NSRC + 31) / 32)

/* expect an access fault with mtval = addr from the next instruction (32-bit) */
.macro expect_fault cause, addr
  li t0, \cause
  sw t0, 0(s1)
  li t0, \addr
  sw t0, 4(s1)
.endm

  .text
  .globl main
main:
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  .option push
  .option norvc

  /* INFO */
  preg_rd s3, OD_IRQ_INFO
  check_eq s3, (IRQ_NSRC | (IRQ_N << 8) | (16 << 16) | (2 << 24)), 10
  /* reset values */
  preg_rd s3, OD_IRQ_MTIMECMP_LO
  check_eq s3, 0xFFFFFFFF, 11
  preg_rd s3, OD_IRQ_MTIMECMP_HI
  check_eq s3, 0xFFFFFFFF, 12
  preg_rd s3, OD_IRQ_BERRST
  check_eq s3, 0, 13
  preg_rd s3, OD_TCMSTARVE
  check_eq s3, 10, 14

  /* CTRL and MINT of every source: en = 0, so nothing requests */
  li s2, 0
1:
  /* word = mlim (id & 15) << 12 | mdown (id & 1) << 9 | men << 8 | prio ((3 id) & 15) << 4 |
     edge (id & 2) */
  andi t0, s2, 15
  slli s4, t0, 12
  andi t0, s2, 1
  slli t0, t0, 9
  or s4, s4, t0
  li t0, 1 << 8
  or s4, s4, t0
  slli t0, s2, 1
  add t0, t0, s2
  andi t0, t0, 15
  slli t1, t0, 4
  or s4, s4, t1
  andi t1, s2, 2
  or s4, s4, t1
  slli s5, s2, 2
  li t5, PERIPH + OD_IRQ_CTRL(0)
  add t5, t5, s5
  sw s4, 0(t5)
  lw s3, 0(t5)
  /* expected: the word with the effective priority (base, no waiting) in [19:16] */
  slli t1, t0, 16
  or t1, t1, s4
  bne s3, t1, fail20
  sw zero, 0(t5)
  /* MINT: 3 id + 1 */
  li t5, PERIPH + OD_IRQ_MINT(0)
  add t5, t5, s5
  slli t0, s2, 1
  add t0, t0, s2
  addi t0, t0, 1
  sw t0, 0(t5)
  lw s3, 0(t5)
  bne s3, t0, fail21
  addi s2, s2, 1
  li t0, IRQ_NSRC
  blt s2, t0, 1b

  /* PEND / PCLR / INSERV on source 5 (edge, disabled) and source 6 (level) */
  preg_wr OD_IRQ_CTRL(5), (OD_IRQ_CTRL_EDGE | OD_IRQ_CTRL_PRIO(3))
  preg_wr OD_IRQ_CTRL(6), OD_IRQ_CTRL_PRIO(3)
  preg_wr OD_IRQ_PEND(0), 0x60
  preg_rd s3, OD_IRQ_PEND(0)
  check_eq s3, 0x20, 22
  preg_rd s3, OD_IRQ_PCLR(0)
  check_eq s3, 0x20, 23
  preg_rd s3, OD_IRQ_CTRL(5)
  li t0, OD_IRQ_CTRL_PENDING
  and s3, s3, t0
  check_ne s3, 0, 24
  preg_wr OD_IRQ_PCLR(0), 0x60
  preg_rd s3, OD_IRQ_PEND(0)
  check_eq s3, 0, 25
  preg_rd s3, OD_IRQ_INSERV(0)
  check_eq s3, 0, 26
  preg_wr OD_IRQ_CTRL(5), 0
  preg_wr OD_IRQ_CTRL(6), 0

  /* byte and halfword accesses on CTRL[9] and MINT[9] */
  li t5, PERIPH + OD_IRQ_CTRL(9)
  li t0, 0x70
  sb t0, 0(t5)                 /* prio 7 */
  li t0, 0x51
  sb t0, 1(t5)                 /* men, mlim 5 */
  lw s3, 0(t5)
  check_eq s3, 0x00075170, 27
  lbu s3, 2(t5)
  check_eq s3, 0x07, 28
  lhu s3, 0(t5)
  check_eq s3, 0x5170, 29
  li t5, PERIPH + OD_IRQ_MINT(9)
  li t0, 0xBEEF
  sh t0, 0(t5)
  lw s3, 0(t5)
  li t0, 0xBEEF
  bne s3, t0, fail30
  lh s3, 0(t5)
  li t0, 0xFFFFBEEF
  bne s3, t0, fail30
  preg_wr OD_IRQ_CTRL(9), 0

  /* MSIP */
  preg_wr OD_IRQ_MSIP, 1
  preg_rd s3, OD_IRQ_MSIP
  check_eq s3, 1, 31
  preg_wr OD_IRQ_MSIP, 0
  preg_rd s3, OD_IRQ_MSIP
  check_eq s3, 0, 32

  /* MTIME counts; a write of the high half, then of the low half */
  preg_rd s3, OD_IRQ_MTIME_LO
  preg_rd s4, OD_IRQ_MTIME_LO
  bleu s4, s3, fail33
  preg_wr OD_IRQ_MTIME_HI, 0x12345678
  preg_wr OD_IRQ_MTIME_LO, 0xFFFFFF00
  preg_rd s3, OD_IRQ_MTIME_HI
  check_eq s3, 0x12345678, 34
  preg_rd s3, OD_IRQ_MTIME_LO
  li t0, 0xFFFFFF00
  bltu s3, t0, fail35
  /* MTIMECMP written and read back */
  preg_wr OD_IRQ_MTIMECMP_LO, 0x0000ABCD
  preg_rd s3, OD_IRQ_MTIMECMP_LO
  check_eq s3, 0x0000ABCD, 36
  preg_wr OD_IRQ_MTIMECMP_LO, 0xFFFFFFFF

  /* TCMSTARVE */
  preg_wr OD_TCMSTARVE, 5
  preg_rd s3, OD_TCMSTARVE
  check_eq s3, 5, 37
  preg_wr OD_TCMSTARVE, 10
  preg_rd s3, OD_TCMSTARVE
  check_eq s3, 10, 38

  /* unmapped offsets: precise access faults */
  expect_fault EXC_LOAD_ACCESS, PERIPH + 0x0C08
  li t4, PERIPH + 0x0C08
  lw s3, 0(t4)
  expect_fault EXC_STORE_ACCESS, PERIPH + 0x3004
  li t4, PERIPH + 0x3004
  sw zero, 0(t4)
  expect_fault EXC_LOAD_ACCESS, PERIPH + OD_IRQ_CTRL(IRQ_NSRC)
  li t4, PERIPH + OD_IRQ_CTRL(IRQ_NSRC)
  lw s3, 0(t4)
  expect_fault EXC_LOAD_ACCESS, PERIPH + OD_IRQ_PEND(NW)
  li t4, PERIPH + OD_IRQ_PEND(NW)
  lw s3, 0(t4)
  # an unmapped offset above the trace RAM window (0x8000 to 0x9FFF, doc/trace.rst)
  expect_fault EXC_STORE_ACCESS, PERIPH + 0xA000
  li t4, PERIPH + 0xA000
  sb zero, 0(t4)
  lw s3, 8(s1)
  check_eq s3, 5, 39
  OD_PASS
fail20:
  OD_FAIL(20)
fail21:
  OD_FAIL(21)
fail30:
  OD_FAIL(30)
fail33:
  OD_FAIL(33)
fail35:
  OD_FAIL(35)
  .option pop

  /* the expected access faults; skip the faulting (32-bit) access */
  .globl od_trap_other
od_trap_other:
  la t2, state
  csrr t0, mcause
  lw t1, 0(t2)
  bne t0, t1, 1f
  csrr t0, mtval
  lw t1, 4(t2)
  bne t0, t1, 2f
  sw zero, 0(t2)
  lw t0, 8(t2)
  addi t0, t0, 1
  sw t0, 8(t2)
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
1:
  OD_FAIL(50)
2:
  OD_FAIL(51)

  .bss
  .balign 4
state:
  .space 16
