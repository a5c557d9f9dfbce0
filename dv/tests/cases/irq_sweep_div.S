/*
 * irq_sweep_div: an interrupt take in every E1 cycle of an FDIV, an FSQRT and a DIV
 * (doc/testplan.rst, Interrupt sweeps; doc/fpu.rst and doc/exec.rst, cancel and replay; doc/
 * trap.rst, the take cancels a divide in E1). For each operation, 56 runs each ask the test bench
 * for a pin pulse 0 to 55 cycles after the command; a dependent chain of 12 additions then
 * delays the operation (sweep_op0 FDIV, sweep_op1 FSQRT, sweep_op2 DIV), so the take meets the
 * cycles before the operation's issue, its start cycle (cycle 1, the first cancel point), every
 * iteration cycle, the done cycle (30 for FDIV and FSQRT, 34 for DIV: the last cancel point) and
 * the cycles after it left E1. The bench checks that a take fell in each of the cycles 1 to 30
 * (FDIV, FSQRT) and 1 to 34 (DIV) of the operation (+irq_sweep=ops); the monitor holds every
 * entry to 12 cycles (the take does not wait for the divider) and every return to 8; the
 * scoreboard compares every record, the replayed operation's included, with the reference
 * model, and the program checks each run's result and accrued flags (worked with correctly
 * rounded binary32 arithmetic and exact integer division). The handler is integer only (s10,
 * s11) and 8-byte aligned; machine mode.
 */
#include "od_irq.h"

#define SRC  6
#define RUNS 56

/* one operation's runs: s2 = -1 (no request, warm-up) .. RUNS - 1 (pulse delay) */
.macro op_sweep sym, op, check, code
  li s2, -1
1:
  csrw fflags, zero
  bltz s2, 2f
  slli t0, s2, 15
  li t6, (0xA << 28) | (SRC << 8) | IRQC_PULSE
  add t6, t6, t0
  csrw mscratch, t6
  addi s3, s3, 1
2:
  li s8, 0
  .rept 12
  addi s8, s8, 1
  .endr
\sym:
  \op
  \check
  check_eq s8, 12, (\code + 1)
  /* the request was taken during the run (or right after it) */
  li s9, 400
3:
  lw s4, 0(s1)
  beq s4, s3, 4f
  addi s9, s9, -1
  bnez s9, 3b
  OD_FAIL(\code + 2)
4:
  addi s2, s2, 1
  li t0, RUNS
  blt s2, t0, 1b
.endm

.macro chk_fdiv
  check_f f3, 0x3eaaaaab, 10
  check_fflags FNX, 11
.endm

.macro chk_fsqrt
  check_f f4, 0x3fb504f3, 20
  check_fflags FNX, 21
.endm

.macro chk_div
  check_eq s7, 14285, 30
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_FP_INIT
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC, h_op
  vtab_use vtab
  irq_expect 3 * RUNS
  irq_src SRC, 5, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE
  fli f1, 0x3f800000          /* 1.0 */
  fli f2, 0x40400000          /* 3.0 */
  fli f9, 0x40000000          /* 2.0 */
  li s5, 100000
  li s6, 7
  li s3, 0
  op_sweep sweep_op0, "fdiv.s f3, f1, f2", chk_fdiv, 40
  op_sweep sweep_op1, "fsqrt.s f4, f9", chk_fsqrt, 43
  op_sweep sweep_op2, "div s7, s5, s6", chk_div, 46
  irq_off
  OD_PASS

  .balign 8
h_op:
  /* s10 and s11 belong to the handler: the interrupted code never uses them */
  la s11, state
  lw s10, 0(s11)
  addi s10, s10, 1
  sw s10, 0(s11)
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
  .space 16
