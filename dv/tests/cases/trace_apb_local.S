/* trace_apb_local: the program of trc_apb_local (od_test_dbg_trace_local, +dbg_seq=trace_local):
   core-local accesses to the trace registers in flight in every cycle of long stretches while
   the debug sequence reads and writes the trace registers over the APB window (doc/trace.rst,
   Core-local and APB accesses; doc/debug.rst, Accesses and latency). The trace stays off.
   Three stretches, each a hardware-loop body (the back edge costs no cycle) of 32 accesses in
   32-bit encodings; each runs in one subroutine called three times from one loop (N/8, N, N
   passes), with SYNC points around each call:
     S  stores, a core-local request in every cycle: SW s7 to TRSTART and SB s8 to byte 0 of
        TRSTOP in turn (32 cycles a pass, 256 passes)                  points 1..6
     L  loads of the RAM window 0x8000 .. 0x807C, a RAM read in every second cycle (the request
        cycle and the response cycle of each load; 128 passes)         points 7..12
     M  (SW s7 to TRSTART, load of the RAM window) pairs (96 passes)   points 13..18
   The sequence is idle until the third call of each stretch starts (points 5, 11, 17) and
   drives the window until that call has ended (points 6, 12, 18). mcycle is read around the
   loop inside the subroutine; the second call (APB idle) and the third (APB busy) run the same
   code from the same predictor state, so their difference is the cycles the APB cost the core:
     #0 S, #1 L, #2 M: cycles of the third call minus cycles of the second; the page gives 0.
   Values the sequence expects: TRSTART holds 0x12345678 and TRSTOP byte 0 0x5A while S runs,
   TRSTART 0x12345678 while M runs (the core-local store wins over an APB write). */
#include "od_dbg_test.h"
#include "od_trace_test.h"

#define AL_VSTART  0x12345678
#define AL_VSTOPB  0x5A

  .option norvc
  .text
  .globl main
main:
  OD_LOOP_INIT
  li s0, TRC_REGS
  li s9, TRC_WIN
  li s7, AL_VSTART
  li s8, AL_VSTOPB
  la s6, al_tab

  /* S: s2 = cycles of the second call, s3 of the third */
  li s4, 3
al_loop_s:
  lw t6, 0(s6)
  csrw mscratch, t6
  lw a0, 8(s6)
  call al_run_s
  lw t6, 4(s6)
  csrw mscratch, t6
  mv s2, s3
  mv s3, a0
  addi s6, s6, 12
  addi s4, s4, -1
  bnez s4, al_loop_s
  sub s10, s3, s2

  /* L */
  li s4, 3
al_loop_l:
  lw t6, 0(s6)
  csrw mscratch, t6
  lw a0, 8(s6)
  call al_run_l
  lw t6, 4(s6)
  csrw mscratch, t6
  mv s2, s3
  mv s3, a0
  addi s6, s6, 12
  addi s4, s4, -1
  bnez s4, al_loop_l
  sub s11, s3, s2

  /* M */
  li s4, 3
al_loop_m:
  lw t6, 0(s6)
  csrw mscratch, t6
  lw a0, 8(s6)
  call al_run_m
  lw t6, 4(s6)
  csrw mscratch, t6
  mv s2, s3
  mv s3, a0
  addi s6, s6, 12
  addi s4, s4, -1
  bnez s4, al_loop_m
  sub s5, s3, s2

  OD_RESULT s10
  OD_RESULT s11
  OD_RESULT s5
  dbg_tail
  OD_PASS

/* a0 passes of S; returns a0 = cycles around the loop */
  .balign 8
al_run_s:
  csrr t3, mcycle
  lpsetup 0, a0, al_s_end
  .rept 16
  sw s7, TRSTART(s0)
  sb s8, TRSTOP(s0)
  .endr
al_s_end:
  csrr t4, mcycle
  sub a0, t4, t3
  ret

/* a0 passes of L */
  .balign 8
al_run_l:
  csrr t3, mcycle
  lpsetup 0, a0, al_l_end
  .set al_o, 0
  .rept 32
  lw t4, al_o(s9)
  .set al_o, al_o + 4
  .endr
al_l_end:
  csrr t4, mcycle
  sub a0, t4, t3
  ret

/* a0 passes of M */
  .balign 8
al_run_m:
  csrr t3, mcycle
  lpsetup 0, a0, al_m_end
  .set al_o, 0
  .rept 16
  sw s7, TRSTART(s0)
  lw t4, al_o(s9)
  .set al_o, al_o + 4
  .endr
al_m_end:
  csrr t4, mcycle
  sub a0, t4, t3
  ret

#define AL_SYNC(p) ((0xA << 28) | ((p) << 8) | DBGC_SYNC)

  .data
  .balign 4
/* per call: the SYNC before it, the SYNC after it, the passes */
al_tab:
  .word AL_SYNC(1), AL_SYNC(2), 32
  .word AL_SYNC(3), AL_SYNC(4), 256
  .word AL_SYNC(5), AL_SYNC(6), 256
  .word AL_SYNC(7), AL_SYNC(8), 16
  .word AL_SYNC(9), AL_SYNC(10), 128
  .word AL_SYNC(11), AL_SYNC(12), 128
  .word AL_SYNC(13), AL_SYNC(14), 12
  .word AL_SYNC(15), AL_SYNC(16), 96
  .word AL_SYNC(17), AL_SYNC(18), 96
