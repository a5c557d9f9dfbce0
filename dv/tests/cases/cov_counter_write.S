/* cov_counter_write: writes of the machine counters (doc/registers.rst: mcycle, minstret and
   mhpmcounter3..9 are MRW 64-bit counters; a CSR write to a counter half takes precedence over
   that cycle's increment). minstret and minstreth are exact (the model checks every read): the
   instruction after a write reads the written half. mcycle and the event counters are read
   from the design: after a write they must read at least the written value and less than the
   written value plus a bound, and a write of the high half must show in the high half. */
#include "od_test.h"

/* the counter csr, written with lo, must read within [lo, lo + 64) right after */
.macro cnt_lo csr, lo, code
  li t0, \lo
  csrw \csr, t0
  csrr t1, \csr
  sub t2, t1, t0
  li t3, 64
  bgeu t2, t3, fail
  li a5, \code
.endm

/* the high half csrh, written with hi, reads hi (the low half was written small just before) */
.macro cnt_hi csr, csrh, hi, code
  csrw \csr, zero
  li t0, \hi
  csrw \csrh, t0
  csrr t1, \csrh
  check_eq t1, \hi, \code
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  /* minstret: exact */
  li t0, 1000
  csrw minstret, t0
  csrr a0, minstret
  nop
  csrr a1, minstret
  check_eq a0, 1000, 10
  sub a1, a1, a0
  check_eq a1, 2, 11
  li t0, 0x12345
  csrw minstreth, t0
  csrr a0, minstreth
  check_eq a0, 0x12345, 12
  /* carry from the low into the high half */
  li t0, 0xfffffffe
  csrw minstret, t0
  nop
  nop
  nop
  csrr a0, minstreth
  check_eq a0, 0x12346, 13
  csrw minstreth, zero
  /* mcycle and the event counters */
  cnt_lo mcycle, 5000, 20
  cnt_hi mcycle, mcycleh, 0x55, 21
  cnt_lo mhpmcounter3, 700, 30
  cnt_hi mhpmcounter3, mhpmcounter3h, 0x33, 31
  cnt_lo mhpmcounter5, 900, 40
  cnt_hi mhpmcounter5, mhpmcounter5h, 0x7, 41
  cnt_lo mhpmcounter9, 100, 50
  cnt_hi mhpmcounter9, mhpmcounter9h, 0x99, 51
  /* inhibited counters hold the written value */
  li t0, 0x3fd
  csrw mcountinhibit, t0
  li t0, 4242
  csrw mcycle, t0
  nop
  nop
  csrr a0, mcycle
  check_eq a0, 4242, 60
  li t0, 77
  csrw minstret, t0
  nop
  csrr a0, minstret
  check_eq a0, 77, 61
  csrw mcountinhibit, zero
  csrw mcycleh, zero
  csrw mhpmcounter3h, zero
  csrw mhpmcounter5h, zero
  csrw mhpmcounter9h, zero
  OD_PASS
fail:
  OD_FAIL(1)
