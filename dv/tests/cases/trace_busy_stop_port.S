/* trace_busy_stop_port: TRSTAT.BUSY after a stop of the trace into the port sink with
   back-pressure (doc/trace.rst, Sinks; Registers, TRSTAT.BUSY: a word still on its way to the
   sink counts). Sixteen stops, each after the same pump of indirect jumps and branches and 0 to
   15 cycles more (trace_busy_stop.inc), with TRCTRL 0x3003 (port sink, EN) and 0x3002 to stop,
   each followed by a loop on TRSTAT until BUSY reads 0. The test bench holds trace_ready_i low
   in half of the cycles (+trc_ready=50) and fails when a word leaves trace_o after a core-local
   TRSTAT read that returned BUSY 0 while the trace was stopped (+trc_idle_check); it decodes
   the whole port stream (sixteen segments, each from its SYNC to its OFF) and compares it with
   the retire stream (+trc_last_off: each segment ends with its OFF).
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
  busy_phase \n, TRC_EN | TRC_SINK_PORT | TRC_PRIVM | TRC_PRIVU, \
    TRC_SINK_PORT | TRC_PRIVM | TRC_PRIVU, 0, 100 + 10 * \n
  .endr
  check_eq s3, 120, 1
  OD_PASS
