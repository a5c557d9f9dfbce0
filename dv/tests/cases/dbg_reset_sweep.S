/* dbg_reset_sweep: the program of the reset sweeps of the debug port (doc/debug.rst, Resets),
   with the debug sequences reset_read (od_test_dbg_reset_read), reset_trace
   (od_test_dbg_reset_trace) and reset_hor (od_test_dbg_reset_hor). The sequences reset the
   core many times; every run starts at the boot address:
     a6 = dbg_rs_xword, an X DTCM word holding 0xC0DE5678 that nothing writes
     SYNC 1   then work (dbg_work, loads and stores in X and Y DTCM) in a loop while a7 is 0
   The sequence ends the test: it halts the core, sets a7 (GPR window) and resumes; the loop
   ends after its current pass. */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  la a6, dbg_rs_xword
  li a7, 0
  dbg_sync 1
1:
  li a0, 8
  call dbg_work
  beqz a7, 1b
  dbg_tail
  OD_PASS

#include "dbg_work.inc"

  .data
  .balign 8
  .globl dbg_rs_xword
dbg_rs_xword:
  .word 0xC0DE5678, 0x0BADCAFE
