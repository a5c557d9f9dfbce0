/* ic_miss: the miss cost and the operations that make a line miss again (doc/icache.rst, Miss
   sequence: miss cost = L + 3 cycles; Maintenance operations: invalidate all unlocked lines,
   FENCE.I, invalidate the line of an address). Run with +test=ic +ic_lat=L: the AXI slave
   answers every read L cycles after its AR. A routine of one return, alone in its cache line in
   AXI space, is timed after each preparation (IC_RUN, third call). Figures:
     #0  odicinva before the call - hit: L + 3
     #1  FENCE.I before the call - hit: L + 3
     #2  odicinvl of the line before the call - hit: L + 3
     #3  a later hit - the hit: 0 */
#include "ic_common.inc"

#define CODE IC_CODE

  .text
  .globl main
main:
  ic_copy CODE, ic_r_ret, ic_r_ret_end
  ic_ctl IC_CTL_RESET | IC_CTL_EN
  li s0, CODE
  IC_RUN 0, s0, s2, s1
  IC_RUN 1, s0, s2, s3
  IC_RUN 2, s0, s2, s4
  IC_RUN 3, s0, s2, s5
  IC_RUN 0, s0, s2, s6
  IC_DIFF a4, s3, s1
  OD_RESULT a4
  IC_DIFF a4, s4, s1
  OD_RESULT a4
  IC_DIFF a4, s5, s1
  OD_RESULT a4
  IC_DIFF a4, s6, s1
  OD_RESULT a4
  OD_PASS

  IC_ROUTINES
