/* dbg_err: the refused accesses of the debug port (doc/debug.rst, Register map and error codes),
   with the debug sequence err (od_test_dbg_err). While the program spins in WAIT 1 (running),
   the sequence tries every access that needs a halted core (x18 and a7 writes among them: both
   must be refused) and the accesses refused in any state; it then halts the core and tries the
   refused accesses of a halted core, releases the WAIT and resumes. The program checks that the
   refused x18 write changed nothing (s2 still holds its value). */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  li s2, 0x13579BDF
  dbg_expect 1
  dbg_wait 1
  check_eq s2, 0x13579BDF, 1
  check_eq a7, 1, 2
  dbg_tail
  OD_PASS
