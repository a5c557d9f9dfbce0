/* ic_irq: the interrupt bound with the handler in a locked way of the instruction cache
   (doc/icache.rst, Interrupt bound: entry at most 12 cycles and return at most 8, doc/trap.rst,
   for a handler whose first lines are in a locked way, valid and without a parity error; the
   vector table is in the ITCM). Run with +test=irq: the monitor measures every entry and
   return against the bounds. The handler (one cache line in AXI space) is prefetched into way
   0 (allocation mask 01, odicpf, PFBUSY and FILLBUSY polled to 0), then way 0 is locked and
   only way 1 allowed. The interrupted code is the worst case of irq_latency, in the ITCM: a
   hardware loop whose body holds a DIV, two MACs, four stores into the ITCM, a load from it and
   the loop end; before each of 48 runs the program asks for a pin pulse 16 + d cycles after the
   command (d = 0..47). The program checks that each run was interrupted once and that the loop
   ran all its iterations. */
#include "od_irq.h"
#include "ic_common.inc"

#define SRC     6
#define RUNS    48
#define HANDLER IC_CODE
#define CTL_ON  (IC_CTL_EN | IC_CTL_PCHK)

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  ic_copy HANDLER, h_ic, h_ic_end
  /* the handler's line into way 0, then lock way 0 */
  ic_ctl CTL_ON | IC_CTL_ALLOC(1)
  csrw IC_CSR_INVA, zero
  li t0, HANDLER
  csrw IC_CSR_PF, t0
  ic_idle
  ic_ctl CTL_ON | IC_CTL_ALLOC(2) | IC_CTL_LOCK(1)
  la t5, vtab + 4 * SRC
  li t6, HANDLER
  sw t6, 0(t5)
#include "irq_worst_sweep.inc"

  /* the handler, copied to HANDLER */
  IC_IRQ_HANDLER

  .balign 8
h_unexpected:
  OD_FAIL(60)

  .globl od_trap_other
od_trap_other:
  OD_FAIL(61)

  IRQ_VTAB vtab, h_unexpected

  .section .idata, "aw", @progbits
  .balign 16
ibuf:
  .space 16

  .bss
  .balign 4
state:
  .space 16
