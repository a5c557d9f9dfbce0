/* ic_events: the cache's event counters (doc/icache.rst, Event counters: mhpmcounter10 hits,
   11 misses (demand bursts), 12 miss cycles, 13 prefetches; mcountinhibit bits [13:10]). Run
   with +test=ic +ic_lat=L. Routines of one return, each alone in its cache line: A, and P and
   Q = P + 32. Every counted sequence is run after the same sequence has trained the
   predictors (so that no wrong-path fetch reaches AXI space). Figures (deltas):
     #0  hits over three hit calls of A: at least 3
     #1  misses over three calls of A, each after odicinva: 3
     #2  miss cycles over those three misses: at least 3 (L + 2) (the head waits from the
         cycle after its lookup to the beat's arrival, Miss sequence)
     #3  prefetches over an odicpf of A and a PFEN miss of P (which prefetches Q): 2
     #4  misses over three misses with mcountinhibit.HPM11 set: 0 */
#include "ic_common.inc"

#define CODE_A IC_CODE
#define CODE_P (IC_CODE + 0x100)
#define CODE_Q (IC_CODE + 0x120)
#define CTL_ON (IC_CTL_EN | IC_CTL_PCHK | IC_CTL_ALLOC(3))

.macro count rd, csr, base
  csrr \rd, \csr
  sub \rd, \rd, \base
.endm

  .text
  .globl main
main:
  csrw mcountinhibit, zero
  ic_copy CODE_A, ic_r_ret, ic_r_ret_end
  ic_copy CODE_P, ic_r_ret, ic_r_ret_end
  ic_copy CODE_Q, ic_r_ret, ic_r_ret_end
  ic_ctl CTL_ON
  li s0, CODE_A
  li a4, CODE_P
  /* training runs (the return of P too, so that no fetch runs past it) */
  IC_RUN 0, s0, s2, s1
  IC_RUN 1, s0, s2, s1
  jalr ra, 0(a4)
  /* hits */
  csrr s3, CSR_MHPMCOUNTER10
  IC_RUN 0, s0, s2, s1
  count a2, CSR_MHPMCOUNTER10, s3
  OD_RESULT a2
  /* misses and miss cycles */
  csrr s3, CSR_MHPMCOUNTER11
  csrr s4, CSR_MHPMCOUNTER12
  IC_RUN 1, s0, s2, s1
  count a2, CSR_MHPMCOUNTER11, s3
  count a3, CSR_MHPMCOUNTER12, s4
  OD_RESULT a2
  OD_RESULT a3
  /* prefetches: odicpf of A, then a PFEN miss of P */
  ic_ctl CTL_ON | IC_CTL_PFEN
  csrw IC_CSR_INVA, zero
  ic_idle
  csrr s3, CSR_MHPMCOUNTER13
  csrw IC_CSR_PF, s0
  ic_idle
  jalr ra, 0(a4)
  ic_idle
  count a2, CSR_MHPMCOUNTER13, s3
  OD_RESULT a2
  /* inhibited */
  ic_ctl CTL_ON
  li t0, 1 << 11
  csrw mcountinhibit, t0
  csrr s3, CSR_MHPMCOUNTER11
  IC_RUN 1, s0, s2, s1
  count a2, CSR_MHPMCOUNTER11, s3
  csrw mcountinhibit, zero
  OD_RESULT a2
  OD_PASS

  IC_ROUTINES
