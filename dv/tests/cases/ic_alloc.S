/* ic_alloc: the allocation mask (doc/icache.rst, Replacement and locking: the candidates of a
   fill are ALLOC & ~LOCK; none: the line is used from its fill buffer only). Run with
   +test=ic +ic_lat=L. Routines of one return, X and Y in one set; each timed call of X follows
   an untimed call of Y (IC_RUN with pre). The references for misses are the same sequences with
   the cache disabled (uncached, ic_common.inc, Figures). Figures (third call):
     #0  ALLOC = 01 - uncached: 2 (one way: Y and X replace each other)
     #1  ALLOC = 10 - uncached: 2
     #2  ALLOC = 00, X alone - uncached, X alone: 2 (nothing allocated: X misses every time)
     #3  ALLOC = 11 - ALLOC = 11, X alone: 0 (two ways: both stay; Y's call is untimed) */
#include "ic_common.inc"

#define CODE_X IC_CODE
#define CODE_Y (IC_CODE + IC_WAY_BYTES)
#define CTL_ON (IC_CTL_EN | IC_CTL_PCHK)

  .text
  .globl main
main:
  ic_copy CODE_X, ic_r_ret, ic_r_ret_end
  ic_copy CODE_Y, ic_r_ret, ic_r_ret_end
  li s0, CODE_X
  li a4, CODE_Y
  la s7, ic_p_call
  ic_ctl IC_CTL_PCHK | IC_CTL_ALLOC(3)
  IC_RUN 0, s0, s2, s8, s7
  IC_RUN 0, s0, s2, s9
  ic_ctl CTL_ON | IC_CTL_ALLOC(1)
  csrw IC_CSR_INVA, zero
  IC_RUN 0, s0, s2, s1, s7
  ic_ctl CTL_ON | IC_CTL_ALLOC(3)
  csrw IC_CSR_INVA, zero
  IC_RUN 0, s0, s2, s3, s7
  ic_ctl CTL_ON | IC_CTL_ALLOC(2)
  csrw IC_CSR_INVA, zero
  IC_RUN 0, s0, s2, s4, s7
  ic_ctl CTL_ON | IC_CTL_ALLOC(0)
  csrw IC_CSR_INVA, zero
  IC_RUN 0, s0, s2, s5
  ic_ctl CTL_ON | IC_CTL_ALLOC(3)
  IC_RUN 0, s0, s2, s6
  IC_DIFF a2, s1, s8
  OD_RESULT a2
  IC_DIFF a2, s4, s8
  OD_RESULT a2
  IC_DIFF a2, s5, s9
  OD_RESULT a2
  IC_DIFF a2, s3, s6
  OD_RESULT a2
  OD_PASS

  IC_ROUTINES
