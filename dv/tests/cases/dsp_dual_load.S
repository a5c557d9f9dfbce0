/* dsp_dual_load: the dual X/Y load. Back-to-back dual loads (one per cycle) walking two
   buffers, with a modulo X pointer that wraps and a negative Y modifier; results consumed by the
   next instructions (load-use); a dual load right after stores to the addresses it reads
   (store-to-load forwarding); predicated off; the exceptions: X pointer in Y DTCM, Y pointer in
   X DTCM, a pointer in ITCM, misaligned (X half first), with no register written and no pointer
   updated; and the illegal encodings (same AR twice, same nonzero destination twice). */
#include "od_test.h"

.macro expect_trap n, cause, code
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, \n, \code
  lw t1, 4(t0)
  check_eq t1, \cause, \code + 1
.endm
.macro expect_tval sym, code
  la t0, od_trap_rec
  lw t1, 8(t0)
  check_eq_addr t1, \sym, \code
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_TRAP_INIT od_skip_handler
  /* AR0 -> xsrc, modulo over 6 words; AR1 -> ysrc + 28, m = -4, linear */
  la t0, xsrc
  arwr 0, ARSEL_A, t0
  arwr 0, ARSEL_B, t0
  li t0, 24
  arwr 0, ARSEL_L, t0
  li t0, 4
  arwr 0, ARSEL_M, t0
  la t0, ysrc + 28
  arwr 1, ARSEL_A, t0
  li t0, -4
  arwr 1, ARSEL_M, t0
  /* eight dual loads back to back */
  dld a0, a1, 0, 1
  dld a2, a3, 0, 1
  dld a4, a5, 0, 1
  dld a6, a7, 0, 1
  dld s2, s3, 0, 1
  dld s4, s5, 0, 1
  dld s6, s7, 0, 1        /* X wraps to xsrc */
  dld s8, s9, 0, 1
  add t2, a0, a1          /* x0 + y7 */
  check_eq t2, 0x1000 + 0x20007, 1
  add t2, s6, s7          /* x0 again + y1 */
  check_eq t2, 0x1000 + 0x20001, 2
  add t2, s8, s9          /* x1 + y0 */
  check_eq t2, 0x1001 + 0x20000, 3
  add t2, s4, s5          /* x5 + y2 */
  check_eq t2, 0x1005 + 0x20002, 4
  arrd t3, 0, ARSEL_A
  check_eq_addr t3, xsrc + 8, 5
  arrd t3, 1, ARSEL_A
  check_eq_addr t3, ysrc - 4, 6
  /* a loop of dual loads with the sum consumed right away */
  la t0, xsrc
  arwr 2, ARSEL_A, t0
  li t0, 4
  arwr 2, ARSEL_M, t0
  la t0, ysrc
  arwr 3, ARSEL_A, t0
  li t0, 4
  arwr 3, ARSEL_M, t0
  li t4, 0
  li t5, 6
1:
  dld a0, a1, 2, 3
  add t4, t4, a0
  add t4, t4, a1
  addi t5, t5, -1
  bnez t5, 1b
  li t6, 6 * 0x1000 + 15 + 6 * 0x20000 + 15
  bne t4, t6, fail
  /* address-register control next to multiplies: whatever the bundle boundaries, both orders
     pair */
  .balign 8
  araddi 2, 0
  mul t3, t5, t5
  araddi 2, 0
  mul t3, t5, t5
  araddi 3, 0
  mul t3, t5, t5
  araddi 3, 0
  /* store then dual load of the same words */
  la t0, xsrc + 4
  arwr 4, ARSEL_A, t0
  la t1, ysrc + 8
  arwr 5, ARSEL_A, t1
  li a2, 0x5151
  li a3, 0x6262
  sw a2, 0(t0)
  sw a3, 0(t1)
  dld a4, a5, 4, 5
  check_eq a4, 0x5151, 7
  check_eq a5, 0x6262, 8
  /* predicated off on rd_x (zero): no load, no update */
  li a4, 0
  li a5, 0x77
  dld a4, a5, 4, 5, PRED_NZ
  check_eq a4, 0, 9
  check_eq a5, 0x77, 10
  arrd t3, 4, ARSEL_A
  check_eq_addr t3, xsrc + 4, 11
  dld a4, a5, 4, 5, PRED_Z
  check_eq a4, 0x5151, 12

  /* exceptions: no write, no update */
  li a0, 0x99
  li a1, 0x98
  la t0, ysrc
  arwr 6, ARSEL_A, t0        /* X pointer into Y DTCM */
  la t0, ysrc
  arwr 7, ARSEL_A, t0
t_x_in_y:
  dld a0, a1, 6, 7
  expect_trap 1, EXC_LOAD_ACCESS, 20
  expect_tval ysrc, 22
  check_eq a0, 0x99, 23
  check_eq a1, 0x98, 24
  arrd t3, 6, ARSEL_A
  check_eq_addr t3, ysrc, 25
  la t0, xsrc
  arwr 6, ARSEL_A, t0
  la t0, xsrc + 8            /* Y pointer into X DTCM */
  arwr 7, ARSEL_A, t0
  dld a0, a1, 6, 7
  expect_trap 2, EXC_LOAD_ACCESS, 30
  expect_tval xsrc + 8, 32
  la t0, itcm_word           /* Y pointer into ITCM */
  arwr 7, ARSEL_A, t0
  dld a0, a1, 6, 7
  expect_trap 3, EXC_LOAD_ACCESS, 40
  expect_tval itcm_word, 42
  la t0, xsrc + 1            /* both wrong: misaligned X is reported first */
  arwr 6, ARSEL_A, t0
  la t0, xsrc + 12
  arwr 7, ARSEL_A, t0
  dld a0, a1, 6, 7
  expect_trap 4, EXC_LOAD_MISALIGNED, 50
  expect_tval xsrc + 1, 52
  la t0, xsrc
  arwr 6, ARSEL_A, t0
  la t0, __ydtcm_end - 2     /* misaligned Y: halfword aligned, crossing the Y DTCM end */
  arwr 7, ARSEL_A, t0
  dld a0, a1, 6, 7
  expect_trap 5, EXC_LOAD_MISALIGNED, 60
  expect_tval __ydtcm_end - 2, 62
  check_eq a0, 0x99, 63
  /* illegal encodings */
  dld a0, a1, 3, 3
  expect_trap 6, EXC_ILLEGAL, 70
  dld a0, a0, 2, 3
  expect_trap 7, EXC_ILLEGAL, 80
  dld zero, zero, 2, 3       /* both x0: legal, nothing written */
  expect_trap 7, EXC_ILLEGAL, 90
  OD_PASS
fail:
  OD_FAIL(999)

  OD_SKIP_HANDLER

itcm_word:
  .word 0

  .data
  .balign 8
xsrc:
  .word 0x1000, 0x1001, 0x1002, 0x1003, 0x1004, 0x1005, 0x1006, 0x1007

  .section .ydata, "aw", @progbits
  .balign 8
  .word 0
ysrc:
  .word 0x20000, 0x20001, 0x20002, 0x20003, 0x20004, 0x20005, 0x20006, 0x20007
