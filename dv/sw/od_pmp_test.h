/*
 * od_pmp_test.h: support of the PMP test programs (dv/tests/cases/pmp_*.S, doc/pmp.rst).
 *
 * Register convention: s8 = mepc, s9 = mtval, s10 = mcause of the last trap (s10 = 0: no
 * trap), s11 = resume address of the handler (0: a trap is unexpected and ends the test).
 * The handler keeps the trapping privilege (MRET returns to it), except for an ECALL from user
 * mode, which returns to machine mode: that is how a test leaves user mode.
 *
 *   PMP_HANDLER              defines pmp_handler (mtvec); it uses t6
 *   probe insn...            runs one instruction; s10/s9 tell whether and how it trapped
 *   expect_ok code           fail with code if the last probe trapped
 *   expect_fault c, reg, code  fail unless the last probe trapped with cause c, mtval = reg
 *   to_user label            machine mode -> user mode at label
 *   to_machine               user mode -> machine mode, continuing after the macro
 *   pmp_fail code            ends the test with code from either mode
 *   pmp_napot reg, sym, size reg = pmpaddr of the NAPOT region of size bytes at sym
 *   pmp_word reg, sym, off   reg = (sym + off) >> 2 (TOR bound, NA4 address)
 */
#ifndef OD_PMP_TEST_H
#define OD_PMP_TEST_H

#define PMP_R     0x01
#define PMP_W     0x02
#define PMP_X     0x04
#define PMP_OFF   0x00
#define PMP_TOR   0x08
#define PMP_NA4   0x10
#define PMP_NAPOT 0x18
#define PMP_L     0x80

#ifdef __ASSEMBLER__

.macro pmp_fail code
  li a0, \code
  li s11, 0
  ecall
.endm

.macro probe insn:vararg
  li s10, 0
  la s11, 97f
  \insn
97:
  li s11, 0
.endm

.macro expect_ok code
  beqz s10, 96f
  pmp_fail \code
96:
.endm

.macro expect_fault cause, treg, code
  li t6, \cause
  bne s10, t6, 95f
  beq s9, \treg, 96f
95:
  pmp_fail \code
96:
.endm

.macro to_user label
  li t6, 0x1800
  csrc mstatus, t6
  la t6, \label
  csrw mepc, t6
  mret
.endm

.macro to_machine
  la s11, 98f
  ecall
98:
  li s11, 0
.endm

.macro pmp_napot reg, sym, size
  la \reg, \sym
  srli \reg, \reg, 2
  .if (\size) > 8
  li t6, ((\size) >> 3) - 1
  or \reg, \reg, t6
  .endif
.endm

.macro pmp_word reg, sym, off=0
  la \reg, \sym + \off
  srli \reg, \reg, 2
.endm

.macro PMP_HANDLER
  .balign 4
  .globl pmp_handler
pmp_handler:
  csrr s10, mcause
  csrr s9, mtval
  csrr s8, mepc
  beqz s11, 2f
  li t6, 8
  bne s10, t6, 1f
  li t6, 0x1800
  csrs mstatus, t6
1:
  csrw mepc, s11
  mret
2:
  /* unexpected trap: end the test; the ECALL of pmp_fail keeps its code in a0 */
  li t6, 8
  beq s10, t6, 3f
  li t6, 11
  beq s10, t6, 3f
  li a0, 0x7e
3:
  j od_finish
.endm

#endif /* __ASSEMBLER__ */
#endif /* OD_PMP_TEST_H */
