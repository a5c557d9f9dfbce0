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
  vtab_use vtab
  irq_expect RUNS
  irq_src SRC, 5, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE
  li s5, 100000
  li s6, 7
  li s7, 0x00030005
  li s8, 0x00020003
  la s11, ibuf
  li s2, 0
sweep:
  li s9, 0
  /* pulse command with delay 16 + d: arg = pin | (16 + d) << 7 */
  li t6, (0xA << 28) | ((SRC | (16 << 7)) << 8) | IRQC_PULSE
  slli t0, s2, 15
  add t6, t6, t0
  csrw mscratch, t6
  lpsetupi 0, 6, 2f
  div s4, s5, s6
  macs 0, s7, s8
  sw s4, 0(s11)
  sw s5, 4(s11)
  macs 1, s7, s8
  sw s6, 8(s11)
  lw s10, 0(s11)
  sw s7, 12(s11)
  addi s9, s9, 1
2:
  check_eq s9, 6, 10
  /* the request was taken during the run (or right after it) */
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

  /* the handler, copied to HANDLER: position independent, one cache line */
  .option push
  .option norvc
  .balign 32
h_ic:
  lui t2, %hi(state)
  addi t2, t2, %lo(state)
  lw t0, 0(t2)
  addi t0, t0, 1
  sw t0, 0(t2)
  mret
  .balign 32
h_ic_end:
  .option pop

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
