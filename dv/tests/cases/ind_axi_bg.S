/* ind_axi_bg: background program of od_test_ind_axi_slave. Reserves three regions for the AXI
   master agent and announces them through mscratch (od_axi_mbox commands): 512 B of X DTCM,
   2 KB of Y DTCM ending at a 4 KB boundary and 4 KB of ITCM (.idata) from a 4 KB boundary; the
   program never touches them. While the agent runs its sequence the program keeps both DTCMs
   and the store buffer busy: dual loads walking modulo buffers in X and Y DTCM, their sum, and
   a store per iteration into a ring in X DTCM. The sum is checked against a scalar computation
   (ITER * (2 * sum(x) + sum(y)): the Y buffer is twice as long as the X buffer). START before
   the loop, STOP after it: the test's sequence must be complete by then. ITER is the length
   of the run (the test's sequence must fit in it). */
#define AXI_BG_ITER 160
#define AXI_BG_XBUF
#include "axi_bg_body.inc"
