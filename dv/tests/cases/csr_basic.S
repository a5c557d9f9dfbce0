/* csr_basic: CSR instructions (register and immediate forms, read-only, set and clear) on the
   machine CSRs with their WARL behaviour from doc/registers.rst, the identification CSRs, the
   hart ID sampled at reset (stored to result; the test list checks it), instret across known
   code, the monotonic cycle counters (values taken from the design), the event-counter rules
   and the custom user and machine CSRs of the DSP state. */
#include "od_test.h"
  .text
  .globl main
main:
  OD_DSP_INIT
  /* read, write, set, clear on mscratch */
  li t0, 0x12345678
  csrw mscratch, t0
  csrr a0, mscratch
  check_eq a0, 0x12345678, 1
  li t0, 0xf0
  csrrs a0, mscratch, t0
  check_eq a0, 0x12345678, 2
  csrr a0, mscratch
  check_eq a0, 0x123456f8, 3
  li t0, 0x0f000000
  csrrc a0, mscratch, t0
  csrr a0, mscratch
  check_eq a0, 0x103456f8, 4
  csrrwi a0, mscratch, 0x15
  check_eq a0, 0x103456f8, 5
  csrrsi a0, mscratch, 0x0a
  csrrci a0, mscratch, 0x01
  check_eq a0, 0x1f, 6
  csrr a0, mscratch
  check_eq a0, 0x1e, 7
  /* csrrs with x0 and csrrsi with 0 do not write: allowed on read-only CSRs */
  csrrs a0, mhartid, zero
  csrrsi a1, mhartid, 0
  bne a0, a1, fail
  OD_RESULT a0
  /* identification */
  csrr a0, misa
  check_eq a0, 0x40901124, 8
  csrw misa, zero
  csrr a0, misa
  check_eq a0, 0x40901124, 9
  csrr a0, mvendorid
  check_eq a0, 0, 10
  csrr a0, marchid
  check_eq a0, 0, 11
  csrr a0, mimpid
  check_eq a0, 0, 12
  csrr a0, mconfigptr
  check_eq a0, 0, 13
  /* WARL fields */
  li t0, -1
  csrw mstatus, t0
  csrr a0, mstatus
  check_eq a0, 0x80007888, 14  /* MIE, MPIE, MPP, FS = Dirty and SD */
  li t0, 0x0800           /* MPP = 01 reads as 00 */
  csrw mstatus, t0
  csrr a0, mstatus
  check_eq a0, 0, 15
  csrr a0, mstatush
  check_eq a0, 0, 16
  li t0, 0x1003
  csrw mtvec, t0
  csrr a0, mtvec
  check_eq a0, 0x1000, 17
  li t0, 0x1235
  csrw mepc, t0
  csrr a0, mepc
  check_eq a0, 0x1234, 18
  li t0, -1
  csrw mcause, t0
  csrr a0, mcause
  check_eq a0, 0x8000007f, 19
  csrw mtval, t0
  csrr a0, mtval
  check_eq a0, 0xffffffff, 20
  csrw mie, t0
  csrr a0, mie
  check_eq a0, 0x888, 21
  csrw mie, zero
  csrr a0, mip
  check_eq a0, 0, 22
  /* CY, IR, HPM3..9 (doc/registers.rst) and HPM10..13 (doc/icache.rst, Event counters) */
  csrw mcounteren, t0
  csrr a0, mcounteren
  check_eq a0, 0x3ffd, 23
  csrw mcountinhibit, t0
  csrr a0, mcountinhibit
  check_eq a0, 0x3ffd, 24
  csrw mcountinhibit, zero
  /* instret counts retired instructions: the read, two nops, then the second read */
  csrr a0, minstret
  nop
  nop
  csrr a1, minstret
  sub a1, a1, a0
  check_eq a1, 3, 25
  csrr a0, instret
  csrr a1, instreth
  csrr a2, minstreth
  bne a1, a2, fail
  /* cycle counters: values from the design, only monotonic */
  csrr a0, mcycle
  csrr a1, cycle
  csrr a2, mcycle
  bltu a2, a0, fail
  bltu a1, a0, fail
  csrr a3, mcycleh
  csrr a4, cycleh
  /* event counters and selectors */
  csrr a0, mhpmcounter3
  csrr a0, mhpmcounter9h
  csrr a0, hpmcounter5
  csrr a0, mhpmevent3
  check_eq a0, 3, 26
  csrr a0, mhpmevent9
  check_eq a0, 9, 27
  csrw mhpmevent4, zero
  csrr a0, mhpmevent4
  check_eq a0, 4, 28
  csrr a0, mhpmcounter14
  check_eq a0, 0, 29
  csrr a0, mhpmevent31
  check_eq a0, 0, 30
  /* custom user CSRs */
  li t0, 0x5a
  csrw CSR_ODFLAGS, t0
  csrr a0, CSR_ODFLAGS
  check_eq a0, 0x5a, 31
  csrw CSR_ODFLAGS, zero
  li t0, -1
  csrw CSR_ODGPRSAT, t0
  csrr a0, CSR_ODGPRSAT
  check_eq a0, 0xfffffffe, 32
  csrw CSR_ODGPRSAT, zero
  li t0, 0x1235
  csrw CSR_LP0START, t0
  csrr a0, CSR_LP0START
  check_eq a0, 0x1234, 33
  csrw CSR_LP1END, t0
  csrr a0, CSR_LP1END
  check_eq a0, 0x1234, 34
  csrw CSR_LP0START, zero
  csrw CSR_LP1END, zero
  li t0, 0x1a5
  csrw CSR_ODARMODE, t0
  csrr a0, CSR_ODARMODE
  check_eq a0, 0xa5, 35
  csrw CSR_ODARMODE, zero
  li t0, 0x7
  csrw CSR_ODLBCTL, t0
  csrr a0, CSR_ODLBCTL
  check_eq a0, 1, 36
  csrw CSR_ODLBCTL, zero
  li t0, 0x87654321
  csrw CSR_AR_A(3), t0
  csrw CSR_AR_M(4), t0
  csrw CSR_AR_B(5), t0
  csrw CSR_AR_L(6), t0
  csrr a0, CSR_AR_A(3)
  csrr a1, CSR_AR_M(4)
  csrr a2, CSR_AR_B(5)
  csrr a3, CSR_AR_L(6)
  check_eq a0, 0x87654321, 37
  check_eq a1, 0x87654321, 38
  check_eq a2, 0x87654321, 39
  check_eq a3, 0x87654321, 40
  arrd a4, 3, ARSEL_A
  check_eq a4, 0x87654321, 41
  li t0, 0x1ff
  csrw CSR_ACCH(2), t0
  li t0, 0x13572468
  csrw CSR_ACCL(2), t0
  csrr a0, CSR_ACCH(2)
  check_eq a0, 0xffffffff, 42
  csrr a0, CSR_ACCL(2)
  check_eq a0, 0x13572468, 43
  li t0, 0x7f
  csrw CSR_ACCH(2), t0
  csrr a0, CSR_ACCH(2)
  check_eq a0, 0x7f, 44
  csrr a0, CSR_ACCL(2)
  check_eq a0, 0x13572468, 45
  /* custom machine CSR */
  csrwi CSR_ODCFG, 1
  csrr a0, CSR_ODCFG
  check_eq a0, 1, 46
  csrwi CSR_ODCFG, 0
  OD_PASS
fail:
  OD_FAIL(99)
