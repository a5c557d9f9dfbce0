/* axi_slave_errors: background program of the AXI slave error test (od_test_axi_errors).
   Reserves two regions for the AXI master agent and announces them through mscratch (the
   od_axi_mbox commands): 2 KB of Y DTCM ending at a 4 KB boundary and 4 KB of ITCM (.idata)
   from 0x1000; the program never touches either. While the agent runs its error sequence the
   program keeps both DTCMs and the store buffer busy: dual loads walking modulo buffers in X
   and Y DTCM (the Y buffer is the 2 KB below the reserved region), their sum, and a store per
   iteration into a ring in X DTCM. The sum is checked against a scalar computation
   (ITER * (2 * sum(x) + sum(y)): the Y buffer is twice as long as the X buffer). START before
   the loop, STOP after it: the test's sequence must be complete by then. */
#include "axi_bg_body.inc"
