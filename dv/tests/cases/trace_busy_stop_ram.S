/* trace_busy_stop_ram: TRSTAT.BUSY after a stop of the trace into the RAM sink (doc/trace.rst,
   Sinks: stop the trace, wait for TRSTAT.BUSY = 0, then read TRWPTR bytes; Registers,
   TRSTAT.BUSY: a partial word counts until it is padded). Sixteen stops, each after the same
   pump of indirect jumps and branches and 0 to 15 cycles more (trace_busy_stop.inc), with
   TRCTRL 0x3001 (RAM sink, circular, EN) and 0x3000 to stop. After each stop the program reads
   TRWPTR and the RAM window below it as soon as BUSY reads 0; the test bench decodes each of
   these sixteen streams (+trc_readback=sw) and requires that it ends with the OFF packet of the
   stop at the first instruction not traced, after every outcome bit (+trc_last_off), and the
   program checks that TRWPTR does not move after BUSY read 0.
   Failure codes: 100 + 10 * phase + the check of trace_busy_stop.inc. */
#include "od_test.h"
#include "od_trace_test.h"
#include "trace_busy_stop.inc"

  .text
  .globl main
main:
  li s0, TRC_REGS
  li s3, 0
  .irp n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15
  busy_phase \n, TRC_EN | TRC_PRIVM | TRC_PRIVU, TRC_PRIVM | TRC_PRIVU, 1, 100 + 10 * \n
  .endr
  /* 0 + 1 + ... + 15 fill instructions */
  check_eq s3, 120, 1
  OD_PASS
