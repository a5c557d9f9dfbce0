/* trace_filter_priv: the privilege filter (doc/trace.rst, Filters): TRCTRL.PRIVU alone traces
   user mode only. Machine mode drops to user code twice (MRET); the user code runs a loop and
   a call and returns with ECALL (traced: the exception entry, cause 8); the machine-mode
   handler is not traced. The RAM sink, stopped and read back by software (+trc_sw
   +trc_readback=sw); no packet may be lost. */
#include "od_test.h"
#include "od_trace_test.h"
  .text
  .globl main
main:
  OD_TRAP_INIT handler
  li s9, 0
  csrw mcounteren, zero
  /* PMP entry 0: NAPOT over the whole address space, R W X, so that user mode may run */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  li s0, TRC_REGS
  li t0, TRC_EN | TRC_PRIVU
  sw t0, TRCTRL(s0)
  li s3, 0
  la t0, user_a
to_user:
  csrw mepc, t0
  li t0, 0x1800
  csrc mstatus, t0
  mret
  OD_FAIL(1)

user_a:
  li t1, 6
1:
  add s3, s3, t1
  addi t1, t1, -1
  bnez t1, 1b
  call user_leaf
  ecall
user_b:
  addi s3, s3, 1000
  call user_leaf
  li t1, 3
2:
  addi s3, s3, 1
  addi t1, t1, -1
  bnez t1, 2b
  ecall
user_leaf:
  addi s3, s3, 10
  ret

  .balign 4
handler:
  csrr t0, mcause
  li t1, 8
  bne t0, t1, bad_cause
  addi s9, s9, 1
  li t1, 1
  bne s9, t1, done
  la t0, user_b
  j to_user
done:
  trc_stop
  li s0, TRC_REGS
  lw t1, TRLOST(s0)
  check_eq t1, 0, 2
  trc_read_ram
  /* 21 + 10 + 1000 + 10 + 3 */
  check_eq s3, 1044, 3
  OD_PASS
bad_cause:
  OD_FAIL(4)
