/* ic_prefetch: prefetch of the line of an address (odicpf) and next-line prefetch
   (odicctl.PFEN) (doc/icache.rst, Maintenance operations; Next-line prefetch). Run with
   +test=ic +ic_lat=L (L of at least 4, so that the fill is still busy when the program reads
   odicctl after its odicpf write). Routines of one return, each alone in its cache line: A,
   and P and Q = P + 32 (the next line, same 4 KB page). Figures (IC_RUN, third call):
     #0  odicinva, odicpf of A, PFBUSY and FILLBUSY polled to 0, call of A - A as a hit: 0
     #1  PFEN set: odicinva, call of P, polled to 0, call of Q - Q as a hit: 0 (the miss of P
         prefetched Q)
     #2  the same with PFEN clear - the same with the cache disabled: 2 (a miss against an
         uncached read, ic_common.inc, Figures)
     #3  PFBUSY or FILLBUSY read right after an odicpf write of a line not in the cache: 1 */
#include "ic_common.inc"

#define CODE_A IC_CODE
#define CODE_P (IC_CODE + 0x100)
#define CODE_Q (IC_CODE + 0x120)
#define CTL_ON (IC_CTL_EN | IC_CTL_PCHK | IC_CTL_ALLOC(3))

  .text
  .globl main
main:
  ic_copy CODE_A, ic_r_ret, ic_r_ret_end
  ic_copy CODE_P, ic_r_ret, ic_r_ret_end
  ic_copy CODE_Q, ic_r_ret, ic_r_ret_end
  li s0, CODE_A
  li s7, CODE_Q
  li a4, CODE_P
  la s8, ic_p_call
  ic_ctl IC_CTL_PCHK
  IC_RUN 1, s7, s2, s10, s8, 1
  ic_ctl CTL_ON
  IC_RUN 0, s0, s2, s1
  IC_RUN 0, s7, s2, s3
  /* busy right after the write */
  csrw IC_CSR_INVA, zero
  csrw IC_CSR_PF, s0
  csrr t0, IC_CSR_CTL
  li t1, IC_CTL_PFBUSY | IC_CTL_FILLBUSY
  and t0, t0, t1
  snez s9, t0
  ic_idle
  IC_RUN 4, s0, s2, s4, zero, 1
  ic_ctl CTL_ON | IC_CTL_PFEN
  IC_RUN 1, s7, s2, s5, s8, 1
  ic_ctl CTL_ON
  IC_RUN 1, s7, s2, s6, s8, 1
  IC_DIFF a2, s4, s1
  OD_RESULT a2
  IC_DIFF a2, s5, s3
  OD_RESULT a2
  IC_DIFF a2, s6, s10
  OD_RESULT a2
  OD_RESULT s9
  OD_PASS

  IC_ROUTINES
