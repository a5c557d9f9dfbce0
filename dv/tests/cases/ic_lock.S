/* ic_lock: way locking (doc/icache.rst, Replacement and locking; Maintenance operations). Run
   with +test=ic +ic_lat=L. Routines of one return, each alone in its cache line, A, B and C in
   one set (IC_WAY_BYTES apart). Way 0 is filled with A (allocation mask 01, the locking
   procedure of the page: wait for PFBUSY and FILLBUSY to read 0, then lock way 0 and allow way
   1 only). The references for misses are the same calls with the cache disabled (uncached,
   ic_common.inc, Figures). Figures (IC_RUN, third call):
     #0  odicinva before the call of A - A as a hit: 0 (a locked line survives invalidate-all)
     #1  FENCE.I before the call - hit: 0 (and FENCE.I)
     #2  B and C (untimed) then A, locked - the same with B' and C' instead (512 bytes above B
         and C: another set, the same low address bits for the predictor tables): 0 (A stays
         while B and C take turns in way 1)
     #3  odicinvl of A before the call - uncached: 2 (the operation names the line: locked ways
         included)
     #4  B and C then A, unlocked with both ways allowed - the same with the cache disabled: 2
         (the three lines share two ways and A misses)
     #5  after odicinva, LOCK = 10 with ALLOC = 11 (way 0 the only candidate, way 1 empty): B
         and C then A - the same uncached: 2 (the three lines take turns in way 0)
     #6  LOCK = 11 with ALLOC = 11 after odicinvl of A (no candidate: nothing allocated): A
         alone - A alone uncached: 2 (A misses every time) */
#include "ic_common.inc"

#define CODE_A IC_CODE
#define CODE_B (IC_CODE + IC_WAY_BYTES)
#define CODE_C (IC_CODE + 2 * IC_WAY_BYTES)
#define CODE_B2 (CODE_B + 512)
#define CODE_C2 (CODE_C + 512)
#define CTL_ON  (IC_CTL_EN | IC_CTL_PCHK)

  .text
  .globl main
main:
  ic_copy CODE_A, ic_r_ret, ic_r_ret_end
  ic_copy CODE_B, ic_r_ret, ic_r_ret_end
  ic_copy CODE_C, ic_r_ret, ic_r_ret_end
  ic_copy CODE_B2, ic_r_ret, ic_r_ret_end
  ic_copy CODE_C2, ic_r_ret, ic_r_ret_end
  li s0, CODE_A
  li a4, CODE_B
  li a3, CODE_C
  la s7, ic_p_call2
  /* uncached references */
  ic_ctl IC_CTL_PCHK
  IC_RUN 3, s0, s2, s9
  IC_RUN 0, s0, s2, s10, s7
  /* fill way 0 with A, then lock it */
  ic_ctl CTL_ON | IC_CTL_ALLOC(1)
  csrw IC_CSR_INVA, zero
  IC_RUN 0, s0, s2, s1
  ic_idle
  ic_ctl CTL_ON | IC_CTL_ALLOC(2) | IC_CTL_LOCK(1)
  csrr t0, IC_CSR_CTL
  li t1, 0x337
  and t0, t0, t1
  check_eq t0, CTL_ON | IC_CTL_ALLOC(2) | IC_CTL_LOCK(1), 2
  IC_RUN 0, s0, s2, s1
  IC_RUN 1, s0, s2, s3
  IC_RUN 2, s0, s2, s4
  IC_RUN 0, s0, s2, s6, s7
  li a4, CODE_B2
  li a3, CODE_C2
  IC_RUN 0, s0, s2, a1, s7
  li a4, CODE_B
  li a3, CODE_C
  IC_RUN 3, s0, s2, s5
  /* unlocked, both ways allowed */
  ic_ctl CTL_ON | IC_CTL_ALLOC(3)
  IC_RUN 0, s0, s2, s8, s7
  IC_DIFF a2, s3, s1
  OD_RESULT a2
  IC_DIFF a2, s4, s1
  OD_RESULT a2
  IC_DIFF a2, s6, a1
  OD_RESULT a2
  IC_DIFF a2, s5, s9
  OD_RESULT a2
  IC_DIFF a2, s8, s10
  OD_RESULT a2
  /* lock masks that leave one candidate and none (the candidates are ALLOC & ~LOCK) */
  ic_ctl IC_CTL_PCHK
  IC_RUN 0, s0, s2, s1
  ic_ctl CTL_ON | IC_CTL_ALLOC(3)
  csrw IC_CSR_INVA, zero
  ic_ctl CTL_ON | IC_CTL_ALLOC(3) | IC_CTL_LOCK(2)
  IC_RUN 0, s0, s2, s3, s7
  ic_ctl CTL_ON | IC_CTL_ALLOC(3) | IC_CTL_LOCK(3)
  csrw IC_CSR_INVL, s0
  IC_RUN 0, s0, s2, s4
  IC_DIFF a2, s3, s10
  OD_RESULT a2
  IC_DIFF a2, s4, s1
  OD_RESULT a2
  OD_PASS

  IC_ROUTINES
