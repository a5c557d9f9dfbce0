/* dbg_bp: instruction breakpoints (doc/debug.rst, Run control: Breakpoints), with the debug
   sequence bp (od_test_dbg_bp). a6 points at bp_tab, the addresses the sequence reads through
   the memory window:
     [0] bp_t0  32-bit instruction at a word address
     [1] bp_t1  16-bit instruction at an odd halfword (PC bit 1 set)
     [2] bp_t2  32-bit instruction after a 16-bit one (the younger position of a pair)
     [3] bp_t3  32-bit instruction after an independent ALU instruction
     [4] bp_wrong  the instruction after a taken forward branch (only on the wrong path)
     [5] bp_loop   an instruction in a loop of three iterations
   WAIT 1: every breakpoint index on its own target (bp_run): halts in target order.
   WAIT 2: two breakpoints on bp_t2: one halt, index 0.
   WAIT 3: breakpoints disabled on bp_t0 and bp_t1: no halt.
   WAIT 4: a breakpoint on bp_wrong: no halt.
   WAIT 5: a breakpoint on bp_loop, kept enabled: a halt on each of the three passes.
   WAIT 6 ends the test. The program checks the results of bp_run on every pass. */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  la a6, bp_tab
  dbg_expect 12
  dbg_wait 1
  call bp_run
  dbg_wait 2
  call bp_run
  dbg_wait 3
  call bp_run
  dbg_wait 4
  li t0, 1
  bnez t0, 1f
  .globl bp_wrong
bp_wrong:
  addi s9, s9, 1
1:
  check_eq s9, 0, 5
  dbg_wait 5
  li t1, 3
  li s10, 0
2:
  .globl bp_loop
bp_loop:
  addi s10, s10, 1
  addi t1, t1, -1
  bnez t1, 2b
  check_eq s10, 3, 6
  dbg_wait 6
  dbg_tail
  OD_PASS

  .balign 8
bp_run:
  li s2, 0
  .option push
  .option norvc
  .globl bp_t0
bp_t0:
  addi s2, s2, 1
  .option pop
  .balign 4
  c.nop
  .globl bp_t1
bp_t1:
  c.addi s2, 2
  c.nop
  .option push
  .option norvc
  .globl bp_t2
bp_t2:
  addi s2, s2, 4
  addi t2, zero, 0
  .globl bp_t3
bp_t3:
  addi s2, s2, 8
  .option pop
  check_eq s2, 15, 1
  ret

  .data
  .balign 4
bp_tab:
  .word bp_t0, bp_t1, bp_t2, bp_t3, bp_wrong, bp_loop
