/* dbg_reset_cmd: CMD writes while the core is held in reset (doc/debug.rst, Resets, Commands
   while the core is held in reset), with the debug sequence reset_cmd (od_test_dbg_reset_cmd).
   The program runs twice from the boot address:
     SYNC 1   work (on the first run the sequence holds the core in reset here and sends every
              command; on release the core halts on reset, is resumed and runs again)
     WAIT 2   the sequence halts, releases the WAIT and resumes (second run) */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  dbg_sync 1
  li a0, 300
  call dbg_work
  dbg_wait 2
  dbg_tail
  OD_PASS

#include "dbg_work.inc"
