/* dbg_cdc: round-trip latency of the debug port and back-to-back accesses (doc/debug.rst,
   Accesses and latency), with the debug sequence cdc (od_test_dbg_cdc). The program spins in
   WAIT 1 (running: the sequence measures local, core-side and memory accesses) and is halted
   there for the GPR measurements and the 600 back-to-back accesses; cdc_buf (X DTCM, a6) is
   the sequence's memory scratch, which the program never touches. WAIT 2 ends the test. */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  la a6, cdc_buf
  dbg_expect 2
  dbg_wait 1
  dbg_wait 2
  dbg_tail
  OD_PASS

  .data
  .balign 64
cdc_buf:
  .space 64
