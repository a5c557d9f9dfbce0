/* ind_biu_ifault: ind_biu.S with a jump into the SLVERR region of AXI space (case 5): an
   instruction access fault on the first halfword of an instruction fetched over the master
   port, mcause 1, mtval and mepc the target address; the handler returns to the caller. */
#define IND_BIU_IFAULT_FIRST 1
#include "ind_biu.S"
