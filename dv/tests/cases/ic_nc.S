/* ic_nc: the non-cacheable window (doc/icache.rst, Non-cacheable window and bypass; Integration
   in od_dsp_top): a line in the window is fetched uncached, exactly as with the cache disabled,
   and never becomes a hit; a line outside it stays cacheable. Run with +test=ic +ic_lat=L. Two
   routines of one return, each alone in its cache line: A at IC_CODE (the window: base A, mask
   all of [31:5]) and B 32 bytes above it. Figures (IC_RUN, third call):
     #0  A in the window - A with the cache disabled (odicctl.EN = 0, window off): 0
     #1  A in the window, a later call - the earlier: 0 (never cached)
     #2  B (outside the window, window on) as a hit - A as a hit: 0
     #3  A in the window - A as a hit: at least 1 (an uncached read is slower than a hit)
   The program also checks that odicncb and odicncm read back their fields. */
#include "ic_common.inc"

#define CODE_A IC_CODE
#define CODE_B (IC_CODE + 32)

  .text
  .globl main
main:
  ic_copy CODE_A, ic_r_ret, ic_r_ret_end
  ic_copy CODE_B, ic_r_ret, ic_r_ret_end
  li s0, CODE_A
  li s7, CODE_B
  ic_ctl IC_CTL_RESET
  IC_RUN 0, s0, s2, s5
  ic_ctl IC_CTL_RESET | IC_CTL_EN
  IC_RUN 0, s0, s2, s1
  /* the window: A's line only */
  li t0, 0xFFFFFFFF
  csrw IC_CSR_NCM, t0
  csrr t1, IC_CSR_NCM
  check_eq t1, 0xFFFFFFE0, 2
  li t0, CODE_A | 1
  csrw IC_CSR_NCB, t0
  csrr t1, IC_CSR_NCB
  check_eq t1, CODE_A | 1, 3
  IC_RUN 0, s0, s2, s3
  IC_RUN 0, s0, s2, s4
  IC_RUN 0, s7, s2, s8
  IC_DIFF a4, s3, s5
  OD_RESULT a4
  IC_DIFF a4, s4, s3
  OD_RESULT a4
  IC_DIFF a4, s8, s1
  OD_RESULT a4
  IC_DIFF a4, s3, s1
  OD_RESULT a4
  OD_PASS

  IC_ROUTINES
