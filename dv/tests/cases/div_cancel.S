/* div_cancel: a divide in E1 cancelled by a trap of the older instruction ahead of it, then
   replayed after the handler returns. A misaligned or faulting load directly before a DIV/REM
   traps at W while the divide iterates in E1; the flush cancels the divide, the handler skips
   the load, and the divide restarts from its first cycle. The results must be the full
   quotients and remainders (a divide that resumed mid-iteration, or was not cancelled, would
   give a different value or a doubled write). Machine mode. */
#include "od_test.h"
  .text
  .globl main
main:
  OD_TRAP_INIT od_skip_handler
  la s0, od_trap_rec
  la s1, buf
  li s2, 1000003
  li s3, -977
  li s4, 0x7fffffff
  li s5, 13

  /* misaligned load, then a signed divide of the next bundle */
  lw a1, 1(s1)
  div a0, s2, s3
  check_eq a0, -1023, 1
  lw t0, 0(s0)
  check_eq t0, 1, 2
  lw t0, 4(s0)
  check_eq t0, 4, 3

  /* misaligned load, then a remainder, its result used at once */
  lh a1, 3(s1)
  rem a0, s2, s3
  addi a0, a0, 1
  check_eq a0, 533, 4

  /* load access fault (core-local region, an offset outside the register map), then an
     unsigned divide */
  li t1, 0x00044000
  lw a1, 0(t1)
  divu a0, s4, s5
  check_eq a0, 165191049, 5
  lw t0, 4(s0)
  check_eq t0, 5, 6

  /* back-to-back divides behind a trapping load: the second one must still run */
  lw a1, 3(s1)
  remu a0, s4, s5
  div a2, s3, s5
  check_eq a0, 10, 7
  check_eq a2, -75, 8

  /* the handler changes the divisor: the replayed divide must use the new operand, which only
     holds if the first attempt was cancelled rather than left to finish */
  OD_TRAP_INIT div_handler
  li s6, 7
  lw a1, 1(s1)
  div a0, s2, s6
  check_eq a0, 90909, 11
  OD_TRAP_INIT od_skip_handler

  /* a trapping load after a long divide: the divide commits before the trap */
  div a0, s2, s5
  lw a1, 1(s1)
  check_eq a0, 76923, 9
  lw t0, 0(s0)
  check_eq t0, 5, 10
  OD_PASS

  /* skips the 32-bit trapping load and sets the divisor s6 to 11 */
  .balign 4
div_handler:
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  li s6, 11
  mret

  OD_SKIP_HANDLER

  .data
  .balign 4
buf:
  .word 0x11223344, 0x55667788
