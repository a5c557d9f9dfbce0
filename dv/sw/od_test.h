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
