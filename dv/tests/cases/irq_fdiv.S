/*
 * irq_fdiv: interrupt entries while an FDIV or FSQRT iterates in E1 (doc/trap.rst, Entry and
 * return latency; doc/core.rst, Interrupts: the take cancels an FDIV or FSQRT in E1 like the
 * divide, and the instruction is replayed from the return PC). Each of 48 runs asks the test
 * bench for a pin pulse 16 + 2d cycles after the command (d = 0..47) and then executes a chain
 * of two FDIV and two FSQRT (about 30 cycles each in E1) and a dependent FADD, so the request
 * meets every phase of the iterations. The monitor bounds every entry (at most 12 cycles from
 * the synchronized request to the handler's first instruction in D: the take does not wait for
 * the FPU) and every return; the scoreboard compares every record with the model, which steps
 * the handler at the design's entry point, so a cancelled operation that still wrote its FPR or
 * its flags is a mismatch. The program checks the results and the accrued flags of every run
 * (worked with correctly rounded binary32 arithmetic) and that each run was interrupted once.
 * The handler is short, integer only (s10, s11) and 8-byte aligned. Machine mode.
 */
#include "od_irq.h"

#define SRC  6
#define RUNS 48

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_FP_INIT
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC, h_fdiv
  vtab_use vtab
  irq_expect RUNS
  irq_src SRC, 5, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE
  fli f1, 0x3f800000          /* 1.0 */
  fli f2, 0x40400000          /* 3.0 */
  fli f9, 0x40000000          /* 2.0 */
  li s2, 0
sweep:
  /* pulse command with delay 16 + 2d: arg = pin | (16 + 2d) << 7 */
  li t6, (0xA << 28) | ((SRC | (16 << 7)) << 8) | IRQC_PULSE
  slli t0, s2, 16
  add t6, t6, t0
  csrw mscratch, t6
  fdiv.s f3, f1, f2
  fsqrt.s f4, f9
  fdiv.s f5, f4, f2
  fsqrt.s f6, f3
  fadd.s f7, f5, f6
  check_f f3, 0x3eaaaaab, 10
  check_f f4, 0x3fb504f3, 11
  check_f f5, 0x3ef15bef, 12
  check_f f6, 0x3f13cd3a, 13
  check_f f7, 0x3f863d99, 14
  check_fflags FNX, 15
  /* the request was taken during the run (or right after it) */
  li s3, 400
3:
  lw s4, 0(s1)
  addi t0, s2, 1
  beq s4, t0, 4f
  addi s3, s3, -1
  bnez s3, 3b
  OD_FAIL(16)
4:
  addi s2, s2, 1
  li t0, RUNS
  blt s2, t0, sweep
  irq_off
  OD_PASS

  .balign 8
h_fdiv:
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
