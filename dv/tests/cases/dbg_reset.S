/* dbg_reset: resets of either side and both (doc/debug.rst, Resets), with the debug sequence
   reset (od_test_dbg_reset). The program runs twice from the boot address after a core reset
   and a third time after a reset of both sides, each run to its end:
     SYNC 1   work (the sequence resets the core alone here on the first run)
     WAIT 2   the sequence halts, releases the WAIT and resets the debug side alone: the core
              resumes at DPC and runs on (second run)
     WAIT 3   halted; on the second run the sequence resets both sides; the third run ends
              with a normal resume at WAIT 3 */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  dbg_sync 1
  li a0, 300
  call dbg_work
  dbg_wait 2
  li a0, 50
  call dbg_work
  dbg_wait 3
  dbg_tail
  OD_PASS

#include "dbg_work.inc"
