/* ic_miss: the miss cost and the operations that make a line miss again (doc/icache.rst, Miss
   sequence: miss cost = L + 3 cycles over a hit; Maintenance operations: invalidate all
   unlocked lines, FENCE.I, invalidate the line of an address). Run with +test=ic +ic_lat=L: the
   AXI slave answers every read L cycles after its AR. A routine of one return, alone in its
   cache line in AXI space, is timed after each preparation (IC_RUN, third call). The reference
   is the same call with the cache disabled: an uncached read, L + 1 cycles over a hit
   (ic_common.inc, Figures). Figures:
     #0  odicinva before the call - uncached: 2
     #1  FENCE.I before the call - uncached: 2
     #2  odicinvl of the line before the call - uncached: 2
     #3  a later hit - the first hit: 0 */
#include "ic_common.inc"

#define CODE IC_CODE

  .text
  .globl main
main:
  ic_copy CODE, ic_r_ret, ic_r_ret_end
  li s0, CODE
  ic_ctl IC_CTL_RESET
  IC_RUN 0, s0, s2, s7
  ic_ctl IC_CTL_RESET | IC_CTL_EN
  IC_RUN 0, s0, s2, s1
  IC_RUN 1, s0, s2, s3
  IC_RUN 2, s0, s2, s4
  IC_RUN 3, s0, s2, s5
  IC_RUN 0, s0, s2, s6
  IC_DIFF a4, s3, s7
  OD_RESULT a4
  IC_DIFF a4, s4, s7
  OD_RESULT a4
  IC_DIFF a4, s5, s7
  OD_RESULT a4
  IC_DIFF a4, s6, s1
  OD_RESULT a4
  OD_PASS

  IC_ROUTINES
