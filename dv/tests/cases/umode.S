/* umode: MRET to user mode, user-mode execution, and the traps back to machine mode: ECALL
   from U (cause 8), machine CSRs, counters disabled by mcounteren and MRET illegal in U, and
   user access to the custom user CSRs. The handler returns to U for the illegal accesses and
   switches back to M (MPP = M) on the user ECALL. */
#include "od_test.h"
  .text
  .globl main
main:
  OD_DSP_INIT
  OD_TRAP_INIT u_handler
  li s9, 0                /* trap count, kept by the handler */
  li s8, 0                /* causes seen, one bit per cause */
  csrw mcounteren, zero
  /* PMP entry 0: NAPOT over the whole address space, R W X, so that user mode may run */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  /* user mode: MPP = U, mepc = user code */
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user_code
  csrw mepc, t0
  mret
  OD_FAIL(1)

user_code:
  li a0, 7
  addi a0, a0, 1
  csrr a1, mscratch        /* illegal in U */
  csrr a2, cycle           /* illegal: mcounteren.CY = 0 */
  csrr a2, instret         /* illegal: mcounteren.IR = 0 */
  mret                     /* illegal in U */
  li t0, 0x33
  csrw CSR_ODFLAGS, t0     /* user CSR */
  csrr a3, CSR_ODFLAGS
  arrd a4, 0, ARSEL_A
  ecall                    /* back to M */
back_in_m:
  check_eq a0, 8, 2
  check_eq s9, 5, 3
  li t0, (1 << EXC_ILLEGAL) | (1 << EXC_ECALL_U)
  bne s8, t0, fail
  check_eq a3, 0x33, 4
  /* the return to M left MPP = U (MRET writes the least privileged mode) */
  csrr a0, mstatus
  li t0, 0x1800
  and a0, a0, t0
  check_eq a0, 0, 5
  /* again with the counters enabled for user mode */
  li t0, 5
  csrw mcounteren, t0
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user_code2
  csrw mepc, t0
  mret
user_code2:
  csrr a2, instret         /* allowed now */
  csrr a2, cycle
  ecall
  check_eq s9, 6, 6
  OD_PASS
fail:
  OD_FAIL(99)

  .balign 4
u_handler:
  addi s9, s9, 1
  csrr s10, mcause
  li s11, 1
  sll s11, s11, s10
  or s8, s8, s11
  csrr s11, mepc
  addi s11, s11, 4
  csrw mepc, s11
  li s11, EXC_ECALL_U
  bne s10, s11, 1f
  li s11, 0x1800           /* return to machine mode after the user ECALL */
  csrs mstatus, s11
1:
  mret
