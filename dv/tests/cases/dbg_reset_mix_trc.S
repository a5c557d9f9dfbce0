/* dbg_reset_mix_trc: the program of the mixed reset test of the trace window (doc/trace.rst,
   Registers; doc/debug.rst, Resets), with the debug sequence reset_mix_trc
   (od_test_dbg_reset_mix_trc). The sequence resets the core many times; every run starts at the
   boot address, sets s3 = 0x5EC0C0DE and s4 = 0, then
     SYNC 1   then a loop while a7 is 0: work (dbg_work: loads and stores in X and Y DTCM) and
              core-local accesses of the trace encoder's registers (0x3300 + x): TRSTART and
              TRSTOP written with new values and read back (they must read what was written:
              the trace window's APB side never writes them, and a debug reset does not touch
              the encoder's registers), TRRAMSZ read (the reference model gives
              Cfg.trace_ram_bytes), TRSTAT read (0: the trace stays off, EN = 0 from reset, so no
              event, packet or word is on its way and nothing is lost) and a word of the RAM
              window (0x8000 + 4k) read.
   A wrong read-back ends the program with a failure code: 2 TRSTART, 3 TRSTOP, 4 TRSTAT.
   The sequence ends the test: it halts the core, sets a7 (GPR window) and resumes; the loop
   ends after its current pass. */
#include "od_dbg_test.h"
#include "od_trace_test.h"

  .text
  .globl main
main:
  li s3, 0x5EC0C0DE
  li s4, 0
  li s5, TRC_REGS
  li s6, TRC_WIN
  li a7, 0
  dbg_sync 1
1:
  li a0, 3
  call dbg_work
  /* TRSTART [31:1] and TRSTOP [31:1]: even values, read back */
  addi s4, s4, 6
  slli t0, s4, 4
  xor t0, t0, s4
  andi t0, t0, -2
  sw t0, TRSTART(s5)
  lw t1, TRSTART(s5)
  bne t1, t0, 2f
  not t2, t0
  andi t2, t2, -2
  sw t2, TRSTOP(s5)
  lw t1, TRSTOP(s5)
  bne t1, t2, 3f
  lw t1, TRRAMSZ(s5)
  lw t1, TRSTAT(s5)
  bnez t1, 4f
  andi t3, s4, 0x3C
  add t3, t3, s6
  lw t1, 0(t3)
  beqz a7, 1b
  dbg_tail
  OD_PASS
2:
  OD_FAIL(2)
3:
  OD_FAIL(3)
4:
  OD_FAIL(4)

#include "dbg_work.inc"
