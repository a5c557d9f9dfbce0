/* ic_irq_uncached: the interrupt bound with the handler in a locked way of the instruction cache
   and the interrupted code fetched uncached (doc/icache.rst, Interrupt bound: the entry bound
   of 12 cycles holds, without further condition, when the interrupted code runs uncached; the
   handler's first lines are in a locked way, valid and without a parity error; the vector
   table is in the ITCM). Run with +test=irq: the monitor holds every entry to 12 cycles. The
   interrupted code is a stream of 256 NOPs and a return in a 4 KB page at NC_CODE that the
   non-cacheable window covers (cache enabled), so its lines are uncached reads of the BIU's
   fetch port, several in flight; a request that arrives meets uncached reads that the handler
   redirect drops and whose responses are still to come. The handler (one cache line at
   IC_CODE) is prefetched into way 0 (allocation mask 01, odicpf, PFBUSY and FILLBUSY polled
   to 0), then way 0 is locked and only way 1 allowed. Before each of 96 calls of the stream the
   program asks for a pulse of one edge source 16 + d cycles after the command (d = 0..95); the
   AXI slave agent answers with its random latency and ready. The page gives no return bound
   for a return to uncached code (the return fetch is an uncached read itself): returns into
   the page are measured and printed (+irq_ret_unbounded), not bounded. The program checks that
   each call was interrupted once. */
#include "od_irq.h"
#include "ic_common.inc"

#define SRC     6
#define RUNS    96
#define HANDLER IC_CODE
#define NC_CODE 0x80200000
#define NC_MASK 0xFFFFF000
#define CTL_ON  (IC_CTL_EN | IC_CTL_PCHK)

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  /* the non-cacheable window: the 4 KB page at NC_CODE */
  li t0, NC_CODE | 1
  csrw IC_CSR_NCB, t0
  li t0, NC_MASK
  csrw IC_CSR_NCM, t0
  ic_copy HANDLER, h_ic, h_ic_end
  ic_copy NC_CODE, nc_stream, nc_stream_end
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
  vtab_use vtab
  irq_expect RUNS
  irq_src SRC, 5, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE
  li s10, NC_CODE
  li s2, 0
sweep:
  /* pulse command with delay 16 + d: arg = pin | (16 + d) << 7 */
  li t6, (0xA << 28) | ((SRC | (16 << 7)) << 8) | IRQC_PULSE
  slli t0, s2, 15
  add t6, t6, t0
  csrw mscratch, t6
  jalr ra, 0(s10)
  /* the request was taken during the call (or right after it) */
  li s3, 400
3:
  lw s4, 0(s1)
  addi t0, s2, 1
  beq s4, t0, 4f
  addi s3, s3, -1
  bnez s3, 3b
  OD_FAIL(11)
4:
  addi s2, s2, 1
  li t0, RUNS
  blt s2, t0, sweep
  irq_off
  OD_PASS

  /* the interrupted code, copied to NC_CODE: 256 NOPs and a return (1 KB + 4 bytes) */
  .option push
  .option norvc
  .balign 32
nc_stream:
  .rept 256
  nop
  .endr
  ret
nc_stream_end:
  .option pop

  /* the handler, copied to HANDLER */
  IC_IRQ_HANDLER

  .balign 8
h_unexpected:
  OD_FAIL(60)

  .globl od_trap_other
od_trap_other:
  OD_FAIL(61)

  IRQ_VTAB vtab, h_unexpected

  .bss
  .balign 4
state:
  .space 16
