/* dbg_wp: data watchpoints (doc/debug.rst, Run control: Watchpoints), with the debug sequence
   wp (od_test_dbg_wp). a6 points at wp_tab: the data buffers wp_x (X DTCM, 64-byte aligned)
   and wp_y (Y DTCM), then the PCs of the accesses that must match. At each WAIT the sequence
   programs the watchpoints for the accesses that follow, which the comments give; a matching
   access completes, and the core halts after it with DPC at the next instruction.
     WAIT 1  WP[0] = wp_x + 4, load only: the store does not match, the load (wp_l1) does
     WAIT 2  WP[last] = wp_x + 8, store only: the load does not match, the store (wp_s2) does
     WAIT 3  WP[0] = wp_x + 13, load: the byte load of +12 does not match, the halfword load of
             +12 (wp_h3) covers +13 and matches
     WAIT 4  WP[0] = wp_x, mask 0x3C, load: +64 does not match, +32 (wp_m4) does
     WAIT 5  WP[0] = wp_y + 4, load: the dual load (wp_d5) reads wp_x and wp_y + 4: the Y
             address matches
     WAIT 6  WP[0] and WP[last] = wp_x + 16, load and store: the store (wp_b6) matches with
             index 0
     WAIT 7  WP[0] = wp_x + 20, disabled: no halt
   WAIT 8 ends the test; the program checks the loaded values. */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  OD_DSP_INIT
  la a6, wp_tab
  la s1, wp_x
  dbg_expect 14
  dbg_wait 1
  li t0, 0x11
  sw t0, 4(s1)
wp_l1:
  lw t1, 4(s1)
  check_eq t1, 0x11, 1
  dbg_wait 2
  lw t1, 8(s1)
  li t0, 0x22
wp_s2:
  sw t0, 8(s1)
  dbg_wait 3
  lb t1, 12(s1)
wp_h3:
  lh t2, 12(s1)
  dbg_wait 4
  lw t1, 64(s1)
wp_m4:
  lw t2, 32(s1)
  dbg_wait 5
  la t0, wp_x
  arwr 0, ARSEL_A, t0
  la t0, wp_y + 4
  arwr 1, ARSEL_A, t0
wp_d5:
  dld t1, t2, 0, 1
  check_eq t2, 0x59000001, 2
  dbg_wait 6
  li t0, 0x66
wp_b6:
  sw t0, 16(s1)
  dbg_wait 7
  lw t1, 20(s1)
  check_eq t1, 0x58000005, 3
  dbg_wait 8
  dbg_tail
  OD_PASS

  .data
  .balign 64
wp_x:
  .set i, 0
  .rept 24
  .word 0x58000000 + i
  .set i, i + 1
  .endr
  .balign 4
wp_tab:
  .word wp_x, wp_y, wp_l1, wp_s2, wp_h3, wp_m4, wp_d5, wp_b6

  .section .ydata, "aw"
  .balign 8
wp_y:
  .set i, 0
  .rept 8
  .word 0x59000000 + i
  .set i, i + 1
  .endr
