/* exceptions: every synchronous exception the built units raise, taken in machine mode and
   resumed after the faulting instruction (od_skip_handler): illegal instructions (reserved
   encodings, unimplemented and read-only CSRs, reserved extension fields and predicates,
   dynamic predicates where none is allowed), ECALL, EBREAK and C.EBREAK (mtval = the
   breakpoint's address), misaligned loads and stores of every width, and access faults in the
   core-local region. Checks mcause, mtval and mepc, that a faulting load writes nothing, a
   faulting store stores nothing, and mstatus.MPP after the handler's return. */
#include "od_test.h"

/* expect trap number n with the given cause and tval (a constant, or an address with
   expect_trap_a) at the label's address */
.macro expect_trap n, cause, tval, lab, code
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, \n, \code
  lw t1, 4(t0)
  check_eq t1, \cause, \code + 1
  lw t1, 8(t0)
  check_eq t1, \tval, \code + 2
  lw t1, 12(t0)
  la t2, \lab
  bne t1, t2, fail
.endm
.macro expect_trap_a n, cause, tval, lab, code
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, \n, \code
  lw t1, 4(t0)
  check_eq t1, \cause, \code + 1
  lw t1, 8(t0)
  check_eq_addr t1, \tval, \code + 2
  lw t1, 12(t0)
  la t2, \lab
  bne t1, t2, fail
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_TRAP_INIT od_skip_handler
  la s0, buf
  li s1, 0x11111111

t_illegal_word:
  .word 0xffffffff
  expect_trap 1, EXC_ILLEGAL, 0xffffffff, t_illegal_word, 10
t_illegal_half:
  .half 0x0000
  expect_trap 2, EXC_ILLEGAL, 0, t_illegal_half, 20
t_csr_unimpl:
  csrr a0, 0x7ff
  expect_trap 3, EXC_ILLEGAL, 0x7ff02573, t_csr_unimpl, 30
t_csr_ro:
  csrw mhartid, zero
  expect_trap 4, EXC_ILLEGAL, 0xf1401073, t_csr_ro, 40
t_time:
  csrr a0, time
  expect_trap 5, EXC_ILLEGAL, 0xc0102573, t_time, 50
t_reserved_csr:
  csrr a0, 0x7c7                      /* reserved custom machine CSR number */
  expect_trap 6, EXC_ILLEGAL, 0x7c702573, t_reserved_csr, 60
t_simd_reserved:
  od_c0r 4, 3, a0, a1, a2, 0          /* bit-field group, f2 = 3 reserved */
  expect_trap 7, EXC_ILLEGAL, 0x06c5c50b, t_simd_reserved, 70
t_pred_reserved:
  add16 a0, a1, a2, 0x08              /* pred 01000 reserved */
  expect_trap 8, EXC_ILLEGAL, 0x40c5850b, t_pred_reserved, 80
t_dyn_on_store:
  arsw a1, 0, AM_POSTM, 0, PRED_Z     /* stores allow only static predicates */
  expect_trap 9, EXC_ILLEGAL, 0x08b0705b, t_dyn_on_store, 90
t_unary_reserved:
  od_c0k 5, 0, a0, a1, 10, 0          /* unary operation 10 reserved */
  expect_trap 10, EXC_ILLEGAL, 0x00a5d50b, t_unary_reserved, 100
t_slli16_imm4:
  slli16 a0, a1, 16                   /* imm[4] must be 0 */
  expect_trap 11, EXC_ILLEGAL, 0x0105e50b, t_slli16_imm4, 110

t_ecall:
  ecall
  expect_trap 12, EXC_ECALL_M, 0, t_ecall, 120
t_ebreak:
  ebreak
  expect_trap_a 13, EXC_BREAKPOINT, t_ebreak, t_ebreak, 130
t_cebreak:
  c.ebreak
  expect_trap_a 14, EXC_BREAKPOINT, t_cebreak, t_cebreak, 140

  /* misaligned loads: the destination keeps its value */
  mv a0, s1
t_lh_odd:
  lh a0, 1(s0)
  expect_trap_a 15, EXC_LOAD_MISALIGNED, buf + 1, t_lh_odd, 150
  bne a0, s1, fail
t_lhu_odd:
  lhu a0, 3(s0)
  expect_trap_a 16, EXC_LOAD_MISALIGNED, buf + 3, t_lhu_odd, 160
  la t3, __xdtcm_end         /* halfword aligned, crossing the X DTCM end: misaligned */
t_lw_2:
  lw a0, -2(t3)
  expect_trap_a 17, EXC_LOAD_MISALIGNED, __xdtcm_end - 2, t_lw_2, 170
t_lw_1:
  lw a0, 5(s0)
  expect_trap_a 18, EXC_LOAD_MISALIGNED, buf + 5, t_lw_1, 180
  bne a0, s1, fail
  /* misaligned stores: memory unchanged */
  sw zero, 0(s0)
  sw zero, 4(s0)
t_sw_2:
  sw s1, 2(s0)
  expect_trap_a 19, EXC_STORE_MISALIGNED, buf + 2, t_sw_2, 190
t_sh_odd:
  sh s1, 1(s0)
  expect_trap_a 20, EXC_STORE_MISALIGNED, buf + 1, t_sh_odd, 200
  lw a1, 0(s0)
  lw a2, 4(s0)
  or a1, a1, a2
  check_eq a1, 0, 205
  /* AR load misaligned (halfword aligned, crossing the X DTCM end): no pointer update */
  la t0, __xdtcm_end - 2
  arwr 1, ARSEL_A, t0
  li t0, 4
  arwr 1, ARSEL_M, t0
t_arlw_mis:
  arlw a0, 1, AM_POSTM
  expect_trap_a 21, EXC_LOAD_MISALIGNED, __xdtcm_end - 2, t_arlw_mis, 210
  arrd a3, 1, ARSEL_A
  check_eq_addr a3, __xdtcm_end - 2, 215

  /* access faults in the core-local region: offsets outside the register map */
  li s2, 0x00044000
t_load_fault:
  lw a0, 0(s2)
  expect_trap 22, EXC_LOAD_ACCESS, 0x00044000, t_load_fault, 220
  bne a0, s1, fail
t_store_fault:
  sw s1, 8(s2)
  expect_trap 23, EXC_STORE_ACCESS, 0x00044008, t_store_fault, 230
t_lb_fault:
  lbu a0, 0x7ff(s2)
  expect_trap 24, EXC_LOAD_ACCESS, 0x000447ff, t_lb_fault, 240

  /* after the handler's mret the core is back in M with MPP = U (MRET writes the least
     privileged mode); a trap taken in M sets MPP = M again, seen by the handler */
  csrr a0, mstatus
  li t0, 0x1800
  and a0, a0, t0
  check_eq a0, 0, 250
  /* back-to-back traps: two faulting instructions in a row */
t_pair1:
  ecall
t_pair2:
  ebreak
  expect_trap_a 26, EXC_BREAKPOINT, t_pair2, t_pair2, 260
  OD_PASS
fail:
  OD_FAIL(999)

  OD_SKIP_HANDLER

  .data
  .balign 8
buf:
  .space 16
