/* dbg_step: single step (doc/debug.rst, Run control: Step), with the debug sequence step
   (od_test_dbg_step). At WAIT 1 the sequence sets DPC to step_begin (a6), CTRL.EBREAK_HALT,
   and steps until DPC reaches step_end (a5): straight 32-bit code, pairs of 16-bit
   instructions, a jump, a taken and a not-taken branch, a call and return, an illegal CSR
   access that traps (DPC the trap entry: the handler is stepped through as well, up to its
   MRET), and an EBREAK, which halts with cause EBREAK and DPC at it under EBREAK_HALT (the
   sequence moves DPC past it). Every step retires exactly one instruction. The program checks
   the results after step_end; WAIT 2 ends the test. */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  OD_TRAP_INIT od_skip_handler
  la a6, step_begin
  la a5, step_end
  dbg_expect 2
  dbg_wait 1
  j fail
  .balign 8
step_begin:
  .option push
  .option norvc
  addi s2, zero, 7
  addi s3, s2, 1
  slli s3, s3, 2
  .option pop
  /* 16-bit pairs */
  c.li s0, 3
  c.addi s0, 4
  c.mv s1, s0
  c.slli s1, 1
  /* a jump */
  j 1f
  addi s2, s2, 100
1:
  /* taken and not-taken branches */
  beq s2, s2, 2f
  addi s2, s2, 200
2:
  bne s2, s2, 3f
  addi s2, s2, 1
3:
  call step_leaf
  /* an illegal CSR access: traps, od_skip_handler resumes after it */
  csrr t0, 0x7B0
  /* an EBREAK: under EBREAK_HALT it halts before it executes */
  .option push
  .option norvc
  ebreak
  .option pop
  addi s4, s0, 0
step_end:
  check_eq s2, 8, 1
  check_eq s3, 32, 2
  check_eq s0, 7, 3
  check_eq s1, 14, 4
  check_eq s4, 7, 5
  check_eq s5, 9, 6
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, 1, 7
  lw t1, 4(t0)
  check_eq t1, 2, 8
  dbg_wait 2
  dbg_tail
  OD_PASS
fail:
  OD_FAIL(20)

step_leaf:
  addi s5, zero, 9
  ret

  OD_SKIP_HANDLER
