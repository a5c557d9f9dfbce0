/* dbg_ebreak: EBREAK and C.EBREAK with and without CTRL.EBREAK_HALT (doc/debug.rst, Run
   control: EBREAK), with the debug sequence ebreak (od_test_dbg_ebreak). WAIT 1: the sequence
   sets EBREAK_HALT and records mepc and mcause (set to known values here). eb1 (EBREAK) and eb2
   (C.EBREAK) then halt with cause EBREAK, DPC at them, mepc and mcause unchanged; the sequence
   moves DPC past each. WAIT 2: EBREAK_HALT cleared; eb3 and eb4 take the breakpoint exception
   (od_skip_handler, cause 3), which the program checks. WAIT 3 ends the test. */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  OD_TRAP_INIT od_skip_handler
  li t0, 0x00000444
  csrw mepc, t0
  li t0, 0x0000000B
  csrw mcause, t0
  dbg_expect 5
  dbg_wait 1
  li s2, 0
  .option push
  .option norvc
  .globl dbg_eb1
dbg_eb1:
  ebreak
  .option pop
  addi s2, s2, 1
  .globl dbg_eb2
dbg_eb2:
  c.ebreak
  addi s2, s2, 2
  check_eq s2, 3, 1
  /* nothing trapped: the handler's count is 0, mepc and mcause as written */
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, 0, 2
  csrr t1, mepc
  check_eq t1, 0x444, 3
  csrr t1, mcause
  check_eq t1, 0xB, 4
  dbg_wait 2
  .option push
  .option norvc
dbg_eb3:
  ebreak
  .option pop
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, 1, 5
  lw t1, 4(t0)
  check_eq t1, 3, 6
  lw t1, 12(t0)
  check_eq_addr t1, dbg_eb3, 7
dbg_eb4:
  c.ebreak
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, 2, 8
  lw t1, 12(t0)
  check_eq_addr t1, dbg_eb4, 9
  dbg_wait 3
  dbg_tail
  OD_PASS

  OD_SKIP_HANDLER
