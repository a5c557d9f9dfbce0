/* trace_filter_trig: the trigger filter (doc/trace.rst, Filters, FILT = 10): tracing starts at
   the record at TRSTART and stops after the record at TRSTOP; the section between them (a loop
   with branches and a call) runs three times, the code around it is not traced. The RAM sink,
   stopped and read back by software (+trc_sw +trc_readback=sw); no packet may be lost. */
#include "od_test.h"
#include "od_trace_test.h"
  .text
  .globl main
main:
  li s0, TRC_REGS
  la t0, trig_on
  sw t0, TRSTART(s0)
  la t0, trig_off
  sw t0, TRSTOP(s0)
  li t0, TRC_EN | TRC_FILT_TRIG | TRC_PRIVM | TRC_PRIVU
  sw t0, TRCTRL(s0)
  li s1, 3
  li s3, 0
round:
  li t1, 5
  addi s3, s3, 100
  nop
trig_on:
  addi s3, s3, 1
1:
  addi t1, t1, -1
  add s3, s3, t1
  bnez t1, 1b
  call leaf
trig_off:
  addi s3, s3, 2
  nop
  nop
  addi s1, s1, -1
  bnez s1, round
  trc_stop
  li s0, TRC_REGS
  lw t1, TRLOST(s0)
  check_eq t1, 0, 2
  trc_read_ram
  /* per round: 100 + 1 + (4+3+2+1+0) + 7 + 2 = 120 */
  check_eq s3, 360, 3
  OD_PASS

leaf:
  addi s3, s3, 7
  ret
