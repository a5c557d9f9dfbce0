/* trace_filter_range: the trace encoder's address-range filter (doc/trace.rst, Filters), set up
   by machine-mode software: TRSTART/TRSTOP around a function that is called 20 times from a
   loop outside the range, the RAM sink, then the trace stopped (TRCTRL.EN = 0, TRSTAT.BUSY = 0)
   and the whole stream read back by software through the RAM window (trc_read_ram). The test
   bench decodes the words the program loaded and compares them with the retired instructions
   the filter traces (+trc_sw +trc_readback=sw). No packet may be lost (TRLOST = 0). */
#include "od_test.h"
#include "od_trace_test.h"
  .text
  .globl main
main:
  li s0, TRC_REGS
  la t0, kern_begin
  sw t0, TRSTART(s0)
  la t0, kern_end
  sw t0, TRSTOP(s0)
  li t0, TRC_EN | TRC_FILT_RANGE | TRC_PRIVM | TRC_PRIVU
  sw t0, TRCTRL(s0)
  li s1, 0
  li s2, 20
  li s3, 0
  li s4, 0
outer:
  mv a0, s1
  call kern
  add s3, s3, a0
  andi t1, s1, 3
  bnez t1, 1f
  addi s4, s4, 1
1:
  addi s1, s1, 1
  blt s1, s2, outer
  trc_stop
  li s0, TRC_REGS
  lw t1, TRLOST(s0)
  check_eq t1, 0, 2
  lw t1, TRWPTR(s0)
  beqz t1, fail_empty
  trc_read_ram
  /* sum over i < 20 of i * (i + 1) / 2 = 1330 */
  check_eq s3, 1330, 3
  check_eq s4, 5, 4
  OD_PASS
fail_empty:
  OD_FAIL(5)

  .balign 4
kern_begin:
/* a0 = n: returns n + (n - 1) + ... + 1 */
kern:
  li t2, 0
  beqz a0, 2f
3:
  add t2, t2, a0
  addi a0, a0, -1
  bnez a0, 3b
2:
  mv a0, t2
  ret
kern_end:
  nop
