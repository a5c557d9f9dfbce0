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
