/* f_fs_user: mstatus.FS seen from user mode (Registers page, mstatus.FS; fflags, frm and fcsr
   are user read/write). With FS = Initial, F instructions and the FP CSRs execute in U and an
   FPU instruction sets Dirty; with FS = Off, an F instruction, an FLW and a read of fcsr in U
   are illegal instructions (mtval = the instruction bits) that write nothing. The handler
   skips the illegal instructions and returns to M on ECALL from U. Expected values worked by
   hand; the scoreboard checks every record. */
#include "od_test.h"
#include "od_fp_test.h"

  .text
  .globl main
main:
  OD_TRAP_INIT fsu_handler
  OD_FP_INIT
  li s9, 0                /* illegal-instruction traps, counted by the handler */
  li s8, 0                /* the last mtval */
  la s0, buf
  /* PMP entry 0: NAPOT over the whole address space, R W X, so that user mode may run */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  /* U with FS = Initial */
  la s10, back1
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user1
  csrw mepc, t0
  mret
  OD_FAIL(1)

user1:
  fli f1, ONE
  fadd.s f2, f1, f1
  fdiv.s f3, f1, f2
  fsqrt.s f7, f2
  frflags a0
  fsflags zero
  fsrmi 1
  frcsr a1
  flw f4, 0(s0)
  fsw f2, 4(s0)
  ecall
back1:
  check_eq s9, 0, 2
  check_eq a0, FNX, 3
  check_eq a1, 0x20, 4
  check_f f2, TWO, 5
  check_f f3, HALF, 6
  check_f f4, 0x12345678, 7
  check_f f7, 0x3fb504f3, 17
  lw t0, 4(s0)
  check_eq t0, TWO, 8
  csrr t0, mstatus
  li t1, 0x80006000
  and t0, t0, t1
  check_eq t0, 0x80006000, 9   /* Dirty, SD */

  /* U with FS = Off */
  fsrmi 0
  li t0, 0x6000
  csrc mstatus, t0
  la s10, back2
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user2
  csrw mepc, t0
  li a0, 0
  mret
  OD_FAIL(10)

  .option push
  .option norvc
user2:
  fadd.s f5, f1, f1
  flw f6, 0(s0)
u2_last:
  frcsr a0
  ecall
  .option pop
back2:
  check_eq s9, 3, 11
  la t0, u2_last
  lw t0, 0(t0)
  bne s8, t0, fail
  check_eq a0, 0, 12
  csrr t0, mstatus
  li t1, 0x80006000
  and t0, t0, t1
  check_eq t0, 0, 13
  li t0, 0x2000
  csrs mstatus, t0
  check_f f5, 0, 14
  check_f f6, 0, 15
  OD_PASS
fail:
  OD_FAIL(16)

  /* illegal instruction: count it, keep mtval, skip the 32-bit instruction (back to U);
     ECALL from U: back to M at s10 */
  .balign 4
fsu_handler:
  csrw mscratch, t5
  csrr t5, mcause
  addi t5, t5, -8
  beqz t5, 1f
  addi s9, s9, 1
  csrr s8, mtval
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  csrr t5, mscratch
  mret
1:
  li t5, 0x1800
  csrs mstatus, t5
  csrw mepc, s10
  csrr t5, mscratch
  mret

  .data
  .balign 4
buf:
  .word 0x12345678, 0
