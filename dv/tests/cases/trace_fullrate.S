/* trace_fullrate: the lossless target of doc/trace.rst (Throughput and figures): trace into the
   RAM (circular), sync period 256, no RAM read while tracing, over (A) a loop of pairs whose
   older instruction is a conditional branch (one outcome bit per cycle) and (B) a chain of
   indirect jumps, one every second instruction. Both stay below the page's averages, so no
   packet may be lost: the program checks TRLOST and TRSTAT.OVF; the test bench reads the RAM
   over the APB at the end and compares the decoded trace (+trc_sw +trc_readback=apb
   +trc_ovf=forbid). */
#include "od_test.h"
#include "od_trace_test.h"
  .text
  .globl main
main:
  li s0, TRC_REGS
  li t0, 256
  sw t0, TRSYNC(s0)
  li t0, TRC_EN | TRC_PRIVM | TRC_PRIVU
  sw t0, TRCTRL(s0)
  li a1, 0
  /* A: 64 iterations of 32 (branch, add) pairs */
  li t0, 64
  .balign 8
loop_a:
  .rept 32
  bne zero, zero, fail_taken
  addi a1, a1, 1
  .endr
  addi t0, t0, -1
  bnez t0, loop_a
  /* B: 32 iterations of a chain of 32 blocks (add, jalr to the next block) */
  li t0, 32
  la s5, chain
loop_b:
  jr s5
  .option push
  .option norvc
chain:
  .set i, 1
  .rept 32
  addi a1, a1, 1
  jalr zero, (8 * i)(s5)
  .set i, i + 1
  .endr
  .option pop
  addi t0, t0, -1
  bnez t0, loop_b
  trc_stop
  li s0, TRC_REGS
  lw t1, TRLOST(s0)
  check_eq t1, 0, 2
  lw t1, TRSTAT(s0)
  andi t1, t1, TRST_OVF
  check_eq t1, 0, 3
  /* 64 * 32 + 32 * 32 */
  li t1, 3072
  bne a1, t1, fail_count
  OD_PASS
fail_taken:
  OD_FAIL(4)
fail_count:
  OD_FAIL(5)
