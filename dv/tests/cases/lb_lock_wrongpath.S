/* lb_lock_wrongpath: with loop-buffer lock mode on, a line fetched only on a wrong path is not
   locked (doc/loop_buffer.rst, Lock mode, unlock, invalidate: lines allocated while lock mode
   is on are locked; every locked line holds an instruction the program committed). The
   program invalidates the buffer, turns lock mode on (LBCTL) and runs mispredicted control
   transfers whose wrong paths are whole fetch lines that never execute (each wrong-path block
   sits between .balign 8 boundaries, six lines long, so no executed instruction shares a line
   with it):
     1. a JAL that misses in the BTB (fall-through block wp_jal);
     2. a taken conditional branch that misses in the BTB (fall-through block wp_bc);
     3. a software loop with an always-taken forward branch (first pass: fall-through block
        wp_sw) and a backward branch that is predicted taken when the loop exits;
     4. a hardware loop whose body holds an always-taken forward branch (first iteration:
        fall-through block wp_hw inside the body range).
   It then stops at WAIT 1: the debug sequence (od_test_dbg_lb_lock) reads every LB line while
   the core is halted. Lock mode is turned off, and the buffer unlocked and invalidated, only
   after the release. A run of NOPs follows, so that the lines fetched ahead of the WAIT spin
   have all retired when the program reaches SYNC 2, where the sequence compares the locked
   lines with the retired PCs.
   Debug points: WAIT 1 (buffer read while halted), SYNC 2 (retired lines complete).
   Failure code: 1 the executed-path count (s0) is not 13. */
#include "od_test.h"
#include "od_dbg_test.h"

.macro nop32
  .insn i 0x13, 0, x0, x0, 0
.endm

/* a block of six fetch lines that only a wrong path fetches */
.macro wrong_path
  .balign 8
  .rept 12
  nop32
  .endr
  .balign 8
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  li s0, 0
  li t0, 1
  lbctl LB_INVAL
  lbctl LB_LOCK_ON
  /* 1: JAL, BTB miss */
  j jal_tgt
  wrong_path
jal_tgt:
  addi s0, s0, 1
  /* 2: taken conditional branch, BTB miss */
  bnez t0, bc_tgt
  wrong_path
bc_tgt:
  addi s0, s0, 1
  /* 3: software loop, four passes */
  li t1, 4
sw_top:
  bnez t0, sw_skip
  wrong_path
sw_skip:
  addi s0, s0, 1
  addi t1, t1, -1
  bnez t1, sw_top
  /* 4: hardware loop, seven iterations */
  lpsetupi 0, 7, hw_end
  bnez t0, hw_skip
  wrong_path
hw_skip:
  addi s0, s0, 1
hw_end:
  dbg_wait 1
  lbctl LB_LOCK_OFF
  lbctl LB_UNLOCK
  lbctl LB_INVAL
  .rept 32
  nop32
  .endr
  dbg_sync 2
  check_eq s0, 13, 1
  dbg_tail
  OD_PASS
