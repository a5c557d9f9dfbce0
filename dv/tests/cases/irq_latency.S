/*
 * irq_latency: entry latency in the worst case of the requirements (doc/trap.rst, Entry and
 * return latency; doc/irq.rst, Entry latency budget): a divide in flight, a MAC in E2, a loop
 * end and stores draining to the ITCM. The kernel is a hardware loop whose body holds a DIV,
 * two MACs, four stores into the ITCM (a full store buffer drains first, at the ITCM bank the
 * vector and handler fetches use), a load from the ITCM (a data-side ITCM read in E2 at the take
 * holds the bank) and the loop end. Before each of 48 runs the program asks the
 * test bench for a pin pulse 16 + d cycles after the command (d = 0..47), so the request meets
 * every phase of the loop body. The monitor measures every entry (at most 12 cycles from the
 * synchronized request to the handler's first instruction in D) and every return (at most 8
 * from the MRET's issue to the return target in D). The handler is short and 8-byte aligned;
 * the program checks that each run was interrupted once and that the loop ran all iterations
 * (the loop state survives the entry and the return).
 */
#include "od_irq.h"

#define SRC  6
#define RUNS 48

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  la s1, state
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC, h_lat
#include "irq_worst_sweep.inc"

  .balign 8
h_lat:
  la t2, state
  lw t0, 0(t2)
  addi t0, t0, 1
  sw t0, 0(t2)
  mret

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
