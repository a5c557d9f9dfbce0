/* dbg_lb_inspect: loop-buffer inspection through the debug port has no side effect
   (doc/loop_buffer.rst, Debug read port; doc/debug.rst, LB window). The subroutine `kpass`
   invalidates the loop buffer and runs a loop-buffer kernel (two nested hardware loops, no
   branch) timed with mcycle, mhpmcounter3 (ITCM line reads) and mhpmcounter4 (loop-buffer
   hits). The program runs it three times: a warm-up pass (predictor and BTB state), pass A
   without inspection and pass B while the debug sequence (od_test_dbg_loop_lb_inspect) reads
   every loop-buffer line through the LB window again and again. The same delay loop precedes
   A and B. A breakpoint at `lb_snap` after each pass lets the sequence read the buffer, which
   must be the same after A and B. The program compares the figures of A and B itself:
   results #0..#2 are B - A for cycles, ITCM reads and hits (pass limit 0: equality), #3..#5
   the figures of A and #6..#8 those of B.
   Debug points: SYNC lb_snap (address), WAIT 1 (breakpoint set), SYNC 2 (inspection on),
   SYNC 3 (done).
   Failure codes: 1 cycles differ, 2 ITCM reads differ, 3 hits differ, 4 no hit, 5 kernel
   result. */
#include "od_test.h"
#include "od_dbg_test.h"

.macro nop32
  .insn i 0x13, 0, x0, x0, 0
.endm
.macro dbg_sync_addr lab
  la t6, \lab
  slli t6, t6, 8
  li t5, (0xA << 28) | DBGC_SYNC
  or t6, t6, t5
  csrw mscratch, t6
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  dbg_sync_addr lb_snap
  dbg_wait 1
  la a0, fig_w
  call kpass
  dbg_sync 4
  call delay
  la a0, fig_a
  call kpass
  dbg_sync 2
  call delay
  la a0, fig_b
  call kpass
  dbg_sync 3
  la s0, fig_a
  la s1, fig_b
  lw t0, 0(s0)
  lw t1, 0(s1)
  sub a1, t1, t0
  OD_RESULT a1
  lw t0, 4(s0)
  lw t1, 4(s1)
  sub a2, t1, t0
  OD_RESULT a2
  lw t0, 8(s0)
  lw t1, 8(s1)
  sub a3, t1, t0
  OD_RESULT a3
  .irp off, 0, 4, 8
  lw t0, \off(s0)
  OD_RESULT t0
  .endr
  .irp off, 0, 4, 8
  lw t0, \off(s1)
  OD_RESULT t0
  .endr
  check_eq a1, 0, 1
  check_eq a2, 0, 2
  check_eq a3, 0, 3
  lw t0, 8(s0)
  beqz t0, fail4
  lw t0, 12(s0)
  lw t1, 12(s1)
  bne t0, t1, fail5
  OD_PASS
fail4:
  OD_FAIL(4)
fail5:
  OD_FAIL(5)

  /* 300 iterations of a counted branch loop */
delay:
  li t0, 300
1:
  addi t0, t0, -1
  bnez t0, 1b
  ret

  /* a0: {cycles, ITCM reads, hits, kernel sum} of one pass */
  .balign 8
kpass:
  lbctl LB_INVAL
  la s2, ktab
  li s3, 0
  csrr a4, CSR_MCYCLE
  csrr a5, CSR_MHPMCOUNTER3 + HPM_ITCM_READ - 3
  csrr a6, CSR_MHPMCOUNTER3 + HPM_LB_HIT - 3
  lpsetupi 1, 160, k_out
  mv s4, s2
  muls 0, x0, x0
  lpsetupi 0, 16, k_in
  lw t0, 0(s4)
  addi s4, s4, 4
  macs 0, t0, t0
  add s3, s3, t0
k_in:
  extr t1, 0
  add s3, s3, t1
k_out:
  csrr t1, CSR_MCYCLE
  csrr t2, CSR_MHPMCOUNTER3 + HPM_ITCM_READ - 3
  csrr t3, CSR_MHPMCOUNTER3 + HPM_LB_HIT - 3
  sub t1, t1, a4
  sub t2, t2, a5
  sub t3, t3, a6
  sw t1, 0(a0)
  sw t2, 4(a0)
  sw t3, 8(a0)
  sw s3, 12(a0)
lb_snap:
  .rept 32
  nop32
  .endr
  ret

  .data
  .balign 16
fig_w:
  .word 0, 0, 0, 0
fig_a:
  .word 0, 0, 0, 0
fig_b:
  .word 0, 0, 0, 0
ktab:
  .word 0x00010002, 0x0003fffc, 0x7fff0005, 0x8000fff9, 0x00120034, 0xff00ff00, 0x00400040
  .word 0x1234abcd, 0x00000001, 0xfffffffe, 0x00070009, 0x01000100, 0x55aa33cc, 0x00ff00ff
  .word 0xc0003fff, 0x0badf00d
