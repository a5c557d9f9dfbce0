/* dbg_halt: run control (doc/debug.rst, Run control), with the debug sequence halt
   (od_test_dbg_halt). The sequence sets CTRL.HALT_ON_RESET and resets the core alone: the core
   halts at the boot address before its first instruction (cause RESET); it resumes and the
   program starts again. Point 1: the sequence halts and resumes the work loop at random points
   (cause HALT, DPC the next PC of the last retired instruction, nothing retired while halted),
   with HALT/RESUME races in between. Point 3: a WFI with interrupts off; the halt request wakes
   it (the WFI retires, DPC is the next instruction). WAIT 4 ends the test. */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  dbg_expect 12
  dbg_sync 1
  li a0, 600
  call dbg_work
  dbg_sync 2
  li a0, 200
  call dbg_work
  /* interrupts off: only the halt request ends the WFI */
  csrw mie, zero
  csrci mstatus, 8
  dbg_sync 3
  .globl dbg_halt_wfi
dbg_halt_wfi:
  wfi
  addi s2, zero, 5
  check_eq s2, 5, 1
  dbg_wait 4
  dbg_tail
  OD_PASS

#include "dbg_work.inc"
