/* mut_trap_csr: the level and threshold CSRs of the trap unit read back what was written
   (doc/trap.rst, CSRs: odlevel [3:0] current level, odthresh [3:0] threshold; both machine
   mode, reset 0), each with a value the other does not hold, so that a read of one register
   returning the other is seen. Interrupts stay disabled (mstatus.MIE is 0 from reset), so the
   level written takes part in no arbitration. Hand-worked values; the scoreboard also compares
   every CSR read with the reference model. Failure code = number of the check. */
#include "od_test.h"
  .text
  .globl main
main:
  /* both reset to 0 */
  csrr a0, CSR_ODLEVEL
  check_eq a0, 0, 1
  csrr a0, CSR_ODTHRESH
  check_eq a0, 0, 2
  /* threshold 5, level still 0 */
  li t0, 5
  csrw CSR_ODTHRESH, t0
  csrr a0, CSR_ODTHRESH
  check_eq a0, 5, 3
  csrr a0, CSR_ODLEVEL
  check_eq a0, 0, 4
  /* level 10, threshold still 5 */
  li t0, 10
  csrw CSR_ODLEVEL, t0
  csrr a0, CSR_ODLEVEL
  check_eq a0, 10, 5
  csrr a0, CSR_ODTHRESH
  check_eq a0, 5, 6
  /* every bit of the 4-bit fields, in both registers */
  li t0, 15
  csrw CSR_ODTHRESH, t0
  csrw CSR_ODLEVEL, zero
  csrr a0, CSR_ODTHRESH
  check_eq a0, 15, 7
  csrr a0, CSR_ODLEVEL
  check_eq a0, 0, 8
  /* the read-and-write form returns the old threshold */
  li t0, 3
  csrrw a0, CSR_ODTHRESH, t0
  check_eq a0, 15, 9
  csrr a0, CSR_ODTHRESH
  check_eq a0, 3, 10
  /* back to the reset values */
  csrw CSR_ODTHRESH, zero
  csrw CSR_ODLEVEL, zero
  csrr a0, CSR_ODTHRESH
  check_eq a0, 0, 11
  OD_PASS
