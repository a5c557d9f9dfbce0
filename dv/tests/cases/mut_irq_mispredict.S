/* mut_irq_mispredict: a branch in E1 at an interrupt take is discarded without resolving: it
   neither redirects fetch nor trains the predictor nor counts a mispredict, and resolves once
   when it is replayed after the return (doc/core.rst, Kill; doc/trap.rst, Interrupt entry: D
   and E1 are flushed and replayed). Static prediction (odcfg[0] = 1, doc/fetch.rst): a
   conditional branch is predicted taken only on a BTB hit whose entry has the backward bit, so
   every forward taken branch is mispredicted, and a backward taken branch is predicted
   correctly only while its BTB entry lives. Each of NPASS passes asks the interrupt agent for an
   edge pulse 1 to NPASS cycles after the command and runs a block of NCOPY forward taken
   branches; the entry therefore lands at a different point of the block in every pass, many of
   them with a mispredicted branch in E1. The handler only counts and has no branch.
   The BTB is direct mapped on the low bits of the line address, and every taken branch writes
   the entry of its line: a block branch on the loop branch's index would evict it in every pass
   (NPASS - 1 more mispredicts), and whether one does depends on the BTB size. So every block branch
   sits on an even line and the loop branch on an odd line, which share no index in any BTB size.
   The loop branch then mispredicts twice per phase: its first pass (no BTB entry yet) and its
   fall-through at the end. The mispredicted-branch events of mhpmcounter6 are therefore exactly
   NPASS * NCOPY + 2 in each phase: the block's branches, each resolved once, and the loop
   branch. Failure code = number of the check. */
#include "od_irq.h"

/* 32-bit encodings only: the fetch-line layout below is exact */
  .option norvc

#define SRC    5
#define PRIO   7
#define NCOPY  8
#define NPASS  40

/* NCOPY fetch-line pairs [nop | beq x0, x0] [nop | nop], each branch taken over the padding line;
   the block starts 16-byte aligned, so every branch is on an even line */
/* straight-line code: 60 cycles of independent pairs, longer than the pulse delay and the
   entry latency together */
.macro nops
  .rept 120
  nop
  .endr
.endm

.macro blk_mis
  .balign 16
  .rept NCOPY
  .balign 8
  nop
  beq zero, zero, 1f
  nop
  nop
  .balign 8
1:
  .endr
.endm

/* the loop branch in the last word of a 16-byte aligned pair of lines: on an odd line */
.macro loop_end label
  .balign 16
  nop
  nop
  addi s4, s4, -1
  bnez s4, \label
.endm

  .text
  .globl main
main:
  la s1, count
  sw zero, 0(s1)
  OD_TRAP_INIT od_ss_trap_vector
  vtab_set vtab, SRC, h_edge
  vtab_use vtab
  irq_src SRC, PRIO, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE
  csrwi CSR_ODCFG, 1
  /* the agent command of a pulse on SRC, the delay in [27:15] added per pass */
  li s7, 1 << 15
  /* phase A: the entry lands in the block of branches */
  li s6, (0xA << 28) | (SRC << 8) | IRQC_PULSE
  li s4, NPASS
  csrr s2, mhpmcounter6
  .balign 8
pass_a:
  add s6, s6, s7
  csrw mscratch, s6
  blk_mis
  nops
  loop_end pass_a
  nops
  csrr s3, mhpmcounter6
  sub s8, s3, s2
  /* phase B: the same passes with the block after the straight-line code, where every entry
     lands */
  li s6, (0xA << 28) | (SRC << 8) | IRQC_PULSE
  li s4, NPASS
  csrr s2, mhpmcounter6
  .balign 8
pass_b:
  add s6, s6, s7
  csrw mscratch, s6
  nops
  blk_mis
  loop_end pass_b
  nops
  csrr s3, mhpmcounter6
  sub s9, s3, s2
  irq_off
  lw s5, 0(s1)
  OD_RESULT s5
  OD_RESULT s8
  OD_RESULT s9
  check_eq s5, 2 * NPASS, 1
  bne s8, s9, fail_count
  check_eq s9, NPASS * NCOPY + 2, 3
  OD_PASS

fail_count:
  OD_FAIL(2)

  .balign 8
h_edge:
  la t2, count
  lw t0, 0(t2)
  addi t0, t0, 1
  sw t0, 0(t2)
  mret

  .balign 8
h_unexpected:
  OD_FAIL(10)

  /* no exception is expected */
  .globl od_trap_other
od_trap_other:
  OD_FAIL(11)

  IRQ_VTAB vtab, h_unexpected

  .bss
  .balign 4
count:
  .space 4
