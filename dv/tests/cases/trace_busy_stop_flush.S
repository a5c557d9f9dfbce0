/* trace_busy_stop_flush: TRSTAT.BUSY after a stop of the trace into the RAM sink while the
   partial word is flushed during the trace and the debug port reads the RAM (doc/trace.rst,
   Sinks: a read by the debug port takes the RAM port for that cycle and the write waits;
   TRCTRL.FLUSH pads and writes the partial word while tracing; stop, wait for BUSY = 0, read
   TRWPTR bytes). Sixteen stops as in trace_busy_stop_ram, with a write of TRCTRL = EN | FLUSH
   in every pass of the pump (trace_busy_stop.inc); the test bench reads TRRDATA over the APB
   back to back while the program runs (+trc_apb_poll). Each stream read after BUSY 0 must
   end with the OFF of the stop after every outcome bit (+trc_last_off), and TRWPTR must not
   move after BUSY read 0.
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
  busy_phase \n, TRC_EN | TRC_PRIVM | TRC_PRIVU, TRC_PRIVM | TRC_PRIVU, 1, 100 + 10 * \n, 1
  .endr
  check_eq s3, 120, 1
  OD_PASS
