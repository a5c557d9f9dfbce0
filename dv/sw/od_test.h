/*
 * od_test.h: assembler macros shared by the test programs (dv/tests/cases, generated streams).
 *
 *   OD_PASS / OD_FAIL code   end the test through od_finish (crt0.S)
 *   check_eq reg, value, code  fail with code unless reg == value (uses t6)
 *   check_eq_addr reg, sym, code  the same against a symbol address
 *   OD_RESULT reg            store a measured figure to the word result (the test bench prints
 *                            every store to it and checks it against the test's limits)
 *   OD_DSP_INIT              set the datapath state of the extension (flags, GPR saturation
 *                            flags, address registers, bit-reverse modes) to zero through its
 *                            CSRs; programs that use the extension call it first (the design
 *                            does not reset datapath state, the reference model starts at 0)
 *   OD_MAC_INIT              the same for the accumulators (MAC programs)
 *   OD_LOOP_INIT             the same for the hardware-loop registers (loop programs; the
 *                            counts are control state and reset to zero)
 *   OD_FP_INIT               enable the FP state (mstatus.FS = Initial; it resets to Off, where
 *                            every F instruction is illegal), clear fcsr and every FPR (the
 *                            design does not reset the FPRs, the model starts them at 0). Built
 *                            with OD_QEMU_USER (the QEMU user-mode image), the mstatus write is
 *                            a 4-byte no-op: QEMU's user mode runs with the FP state on, and
 *                            every address stays the same as in the design's image
 *   fli freg, value          freg = the bit pattern value (uses t5)
 *   check_f freg, value, code  fail with code unless freg holds the bit pattern (uses t5, t6)
 *   check_fflags value, code  fail with code unless fflags == value; clears fflags (t5, t6)
 *   ft1/ft2/ft3/ft2n/ftcmp/ftcvtw/ftcvts/ftcls  one F instruction on bit patterns, its result
 *                            and its flags checked (f1, f2, f4 operands, f3 result, a1/a2
 *                            integers); the failure code counts up from 1 per check (symbol tc)
 *   OD_TRAP_INIT label       mtvec = label
 *   OD_SKIP_HANDLER          defines od_skip_handler: counts traps, records the last mcause,
 *                            mtval and mepc in od_trap_rec, and resumes after the trapping
 *                            instruction (16- or 32-bit, read back from ITCM)
 */
#ifndef OD_TEST_H
#define OD_TEST_H

#include "od_dsp_asm.h"

#ifdef __ASSEMBLER__

#define OD_PASS   li a0, 0; j od_finish
#define OD_FAIL(code) li a0, (code); j od_finish

.macro check_eq reg, value, code
  li t6, \value
  beq \reg, t6, 99f
  li a0, \code
  j od_finish
99:
.endm

.macro check_eq_addr reg, symexpr, code
  la t6, \symexpr
  beq \reg, t6, 99f
  li a0, \code
  j od_finish
99:
.endm

.macro check_ne reg, value, code
  li t6, \value
  bne \reg, t6, 99f
  li a0, \code
  j od_finish
99:
.endm

.macro OD_RESULT reg
  la t6, result
  sw \reg, 0(t6)
.endm

.macro OD_DSP_INIT
  csrw CSR_ODGPRSAT, zero
  csrw CSR_ODARMODE, zero
  .irp n, 0,1,2,3,4,5,6,7
  csrw CSR_AR_A(\n), zero
  csrw CSR_AR_M(\n), zero
  csrw CSR_AR_B(\n), zero
  csrw CSR_AR_L(\n), zero
  .endr
  csrw CSR_ODFLAGS, zero
.endm

.macro OD_MAC_INIT
  .irp n, 0,1,2,3
  csrw CSR_ACCL(\n), zero
  csrw CSR_ACCH(\n), zero
  .endr
  csrw CSR_ODFLAGS, zero
.endm

.macro OD_LOOP_INIT
  csrw CSR_LP0COUNT, zero
  csrw CSR_LP1COUNT, zero
  csrw CSR_LP0START, zero
  csrw CSR_LP0END, zero
  csrw CSR_LP1START, zero
  csrw CSR_LP1END, zero
.endm

.macro OD_FP_INIT
  li t0, 0x2000           /* mstatus.FS = 01 (Initial) */
#ifdef OD_QEMU_USER
  .option push
  .option norvc
  nop
  .option pop
#else
  csrs mstatus, t0
#endif
  .irp n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fmv.w.x f\n, zero
  .endr
  csrw fcsr, zero
  li t0, 0
.endm

.macro fli freg, value
  li t5, \value
  fmv.w.x \freg, t5
.endm

.macro check_f freg, value, code
  fmv.x.w t5, \freg
  li t6, \value
  beq t5, t6, 99f
  li a0, \code
  j od_finish
99:
.endm

.macro check_fflags value, code
  csrrw t5, fflags, zero
  li t6, \value
  beq t5, t6, 99f
  li a0, \code
  j od_finish
99:
.endm

/* Directed F checks. Each takes operands as bit patterns and checks the result bits and the
   flags the instruction raised (fflags is cleared by each check); the failure code is the
   running count tc (set tc to 0 first with OD_FT_BEGIN). */
.macro OD_FT_BEGIN base=0
  .set tc, \base
.endm

/* f3 = op(f1) with rounding mode rm */
.macro ft1 op, rm, a, res, fl
  .set tc, tc + 1
  fli f1, \a
  \op f3, f1, \rm
  check_f f3, \res, tc
  check_fflags \fl, tc
.endm

/* f3 = op(f1, f2) with rounding mode rm */
.macro ft2 op, rm, a, b, res, fl
  .set tc, tc + 1
  fli f1, \a
  fli f2, \b
  \op f3, f1, f2, \rm
  check_f f3, \res, tc
  check_fflags \fl, tc
.endm

/* f3 = op(f1, f2) without a rounding mode (sign injection, min, max) */
.macro ft2n op, a, b, res, fl
  .set tc, tc + 1
  fli f1, \a
  fli f2, \b
  \op f3, f1, f2
  check_f f3, \res, tc
  check_fflags \fl, tc
.endm

/* f3 = op(f1, f2, f4) with rounding mode rm (fused multiply-add family) */
.macro ft3 op, rm, a, b, c, res, fl
  .set tc, tc + 1
  fli f1, \a
  fli f2, \b
  fli f4, \c
  \op f3, f1, f2, f4, \rm
  check_f f3, \res, tc
  check_fflags \fl, tc
.endm

/* a1 = op(f1, f2): compares */
.macro ftcmp op, a, b, res, fl
  .set tc, tc + 1
  fli f1, \a
  fli f2, \b
  \op a1, f1, f2
  check_eq a1, \res, tc
  check_fflags \fl, tc
.endm

/* a1 = fcvt.w[u].s(f1) with rounding mode rm */
.macro ftcvtw op, rm, a, res, fl
  .set tc, tc + 1
  fli f1, \a
  \op a1, f1, \rm
  check_eq a1, \res, tc
  check_fflags \fl, tc
.endm

/* f3 = fcvt.s.w[u](a2) with rounding mode rm */
.macro ftcvts op, rm, i, res, fl
  .set tc, tc + 1
  li a2, \i
  \op f3, a2, \rm
  check_f f3, \res, tc
  check_fflags \fl, tc
.endm

/* a1 = fclass.s(f1) */
.macro ftcls a, res
  .set tc, tc + 1
  fli f1, \a
  fclass.s a1, f1
  check_eq a1, \res, tc
  check_fflags 0, tc
.endm

/* fflags bits */
#define FNX 1
#define FUF 2
#define FOF 4
#define FDZ 8
#define FNV 16

.macro OD_TRAP_INIT label
  la t0, \label
  csrw mtvec, t0
.endm

/* Address register setup: a = addr, m = step, b = base, l = length */
.macro ar_setup ar, addr, step, base, len
  li t6, \addr
  arwr \ar, ARSEL_A, t6
  li t6, \step
  arwr \ar, ARSEL_M, t6
  li t6, \base
  arwr \ar, ARSEL_B, t6
  li t6, \len
  arwr \ar, ARSEL_L, t6
.endm

.macro OD_SKIP_HANDLER
  .balign 4
  .globl od_skip_handler
od_skip_handler:
  csrw mscratch, t5
  la t5, od_trap_rec
  sw t6, 16(t5)
  lw t6, 0(t5)
  addi t6, t6, 1
  sw t6, 0(t5)
  csrr t6, mcause
  sw t6, 4(t5)
  csrr t6, mtval
  sw t6, 8(t5)
  csrr t6, mepc
  sw t6, 12(t5)
  lhu t6, 0(t6)
  andi t6, t6, 3
  addi t6, t6, -3
  csrr t5, mepc
  bnez t6, 98f
  addi t5, t5, 2
98:
  addi t5, t5, 2
  csrw mepc, t5
  la t5, od_trap_rec
  lw t6, 16(t5)
  csrr t5, mscratch
  mret
  .pushsection .bss
  .balign 4
  .globl od_trap_rec
od_trap_rec:
  .space 20   /* count, mcause, mtval, mepc, saved t6 */
  .popsection
.endm

#endif /* __ASSEMBLER__ */
#endif /* OD_TEST_H */
