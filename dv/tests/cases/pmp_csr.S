/* pmp_csr: PMP CSRs (doc/pmp.rst, CSRs): reset values of all 80 numbers 0x3A0..0x3EF, the
   number of implemented entries found by probing (result #0: 8 on npu-control, 4 on
   sensor-hub), WARL read-back of every pmpcfg and pmpaddr register, implemented or not
   (reserved bits [6:5] read 0, R = 0 with W = 1 stored with W = 0, all 32 pmpaddr bits
   writable in every address mode, unimplemented bytes and registers read 0), every CSR
   instruction form on a PMP register, and the illegal-instruction trap of a PMP CSR access in
   user mode (mtval = the instruction bits). No entry is locked. Expected values are worked by
   hand from the specification; the scoreboard compares every record with the model. */
#include "od_test.h"
#include "od_pmp_test.h"
  .option norvc
  .text
  .globl main
main:
  OD_TRAP_INIT pmp_handler
  li s11, 0
  /* reset: every number reads 0 */
  .set csrn, 0x3A0
  .rept 80
  csrr t0, csrn
  bnez t0, f_reset
  .set csrn, csrn + 1
  .endr
  /* probe: write all ones to every pmpaddr, count the ones that read back (s2 = N); the
     implemented ones are pmpaddr0..N-1, each reads back all ones, the others 0 */
  li s2, 0
  li s3, 0                  /* 1 once a register read 0 */
  li t1, -1
  .set csrn, 0x3B0
  .rept 64
  csrw csrn, t1
  csrr t0, csrn
  jal a7, probe_one
  .set csrn, csrn + 1
  .endr
  OD_RESULT s2
  /* every pmpaddr back to 0, reads 0 */
  .set csrn, 0x3B0
  .rept 64
  csrw csrn, zero
  csrr t0, csrn
  bnez t0, f_zero
  .set csrn, csrn + 1
  .endr
  /* pmpcfg k: write 0x7F7F7F7F (no L); expected 0x1F for each byte of an implemented entry
     (4k + j < N), 0 otherwise */
  li t1, 0x7f7f7f7f
  li s4, 0                  /* 4k */
  .set csrn, 0x3A0
  .rept 16
  csrw csrn, t1
  csrr t0, csrn
  li a1, 0x1f1f1f1f
  call cfg_expect
  bne t0, a0, f_cfg
  csrw csrn, zero
  csrr t0, csrn
  bnez t0, f_cfg
  addi s4, s4, 4
  .set csrn, csrn + 1
  .endr
  /* legalization: bytes 0x65 (R X, bits 6:5) -> 0x05, 0x6E (TOR W X) -> 0x0C, 0x6F -> 0x0F,
     0x7D (NAPOT R X) -> 0x1D; 0x02 (W) -> 0x00, 0x0A (TOR W) -> 0x08, 0x0E -> 0x0C,
     0x1E (NAPOT W X) -> 0x1C, 0x1B (NAPOT R W) kept */
  li t1, 0x7d6f6e65
  csrw pmpcfg0, t1
  csrr t0, pmpcfg0
  check_eq t0, 0x1d0f0c05, 10
  li t1, 0x1e0e0a02
  csrrw t0, pmpcfg0, t1
  check_eq t0, 0x1d0f0c05, 11
  csrr t0, pmpcfg0
  check_eq t0, 0x1c0c0800, 12
  li t1, 0x1b1e0a02
  csrw pmpcfg1, t1
  csrr t0, pmpcfg1
  li s4, 4
  li a1, 0x1b1c0800
  call cfg_expect
  beq t0, a0, 8f
  pmp_fail 13
8:
  /* pmpaddr keeps all 32 bits in every mode: entries 0..3 OFF, TOR, NA4, NAPOT */
  li t1, 0x18100800
  csrw pmpcfg0, t1
  li t1, -1
  csrw pmpaddr0, t1
  li t1, 0x12345678
  csrw pmpaddr1, t1
  li t1, 0x87654321
  csrw pmpaddr2, t1
  li t1, 0xaaaaaaaa
  csrw pmpaddr3, t1
  csrr t0, pmpaddr0
  check_eq t0, 0xffffffff, 20
  csrr t0, pmpaddr1
  check_eq t0, 0x12345678, 21
  csrr t0, pmpaddr2
  check_eq t0, 0x87654321, 22
  csrr t0, pmpaddr3
  check_eq t0, 0xaaaaaaaa, 23
  li t1, 0x18181818
  csrw pmpcfg0, t1
  csrr t0, pmpaddr3
  check_eq t0, 0xaaaaaaaa, 24
  csrr t0, pmpaddr2
  check_eq t0, 0x87654321, 25
  /* CSR instruction forms: reads without a write, set and clear, immediates */
  csrrs t0, pmpaddr1, zero
  check_eq t0, 0x12345678, 30
  csrrc t0, pmpaddr1, zero
  check_eq t0, 0x12345678, 31
  csrrsi t0, pmpaddr1, 0
  csrrci t0, pmpaddr1, 0
  check_eq t0, 0x12345678, 32
  csrrsi t0, pmpaddr1, 7
  check_eq t0, 0x12345678, 33
  csrrci t0, pmpaddr1, 0x1f
  check_eq t0, 0x1234567f, 34
  csrr t0, pmpaddr1
  check_eq t0, 0x12345660, 35
  li t1, 0xff000000
  csrrc t0, pmpaddr1, t1
  csrr t0, pmpaddr1
  check_eq t0, 0x00345660, 36
  li t1, 0x0000000b
  csrrs t0, pmpcfg0, t1     /* byte 0: 0x18 | 0x0B = NAPOT R W */
  csrr t0, pmpcfg0
  check_eq t0, 0x1818181b, 37
  csrrci t0, pmpcfg0, 0x1   /* R cleared: W without R is stored with W = 0 */
  csrr t0, pmpcfg0
  check_eq t0, 0x18181818, 38
  csrrwi t0, pmpcfg0, 0x1f  /* entry 0 NAPOT R W X, entries 1..3 OFF */
  csrr t0, pmpcfg0
  check_eq t0, 0x0000001f, 39
  csrw pmpaddr16, t1        /* unimplemented: ignored */
  csrr t0, pmpaddr16
  check_eq t0, 0, 40
  csrs pmpcfg15, t1
  csrr t0, pmpcfg15
  check_eq t0, 0, 41
  /* user mode: entry 0 over the whole space (pmpaddr0 all ones, NAPOT R W X); every PMP CSR
     access is an illegal instruction with mtval = its bits */
  li t1, -1
  csrw pmpaddr0, t1
  la t1, u_csr0
  lw s3, 0(t1)
  la t1, u_csr1
  lw s4, 0(t1)
  la t1, u_csr2
  lw s5, 0(t1)
  la t1, u_csr3
  lw s6, 0(t1)
  la t1, u_csr4
  lw s7, 0(t1)
  to_user u_start
u_start:
  probe u_csr0: csrr t0, pmpcfg0
  expect_fault EXC_ILLEGAL, s3, 50
  probe u_csr1: csrr t0, pmpcfg15
  expect_fault EXC_ILLEGAL, s4, 51
  probe u_csr2: csrw pmpaddr0, zero
  expect_fault EXC_ILLEGAL, s5, 52
  probe u_csr3: csrr t0, pmpaddr63
  expect_fault EXC_ILLEGAL, s6, 53
  probe u_csr4: csrrs t0, pmpcfg1, zero
  expect_fault EXC_ILLEGAL, s7, 54
  to_machine
  csrr t0, pmpaddr0
  check_eq t0, 0xffffffff, 55
  OD_PASS

f_reset:
  pmp_fail 1
f_zero:
  pmp_fail 3
f_cfg:
  pmp_fail 4

/* one probed pmpaddr read back in t0 (written all ones, t1): counts it in s2 while every
   register so far read all ones; returns through a7 */
probe_one:
  beqz t0, 2f
  bne t0, t1, 3f            /* neither all ones nor 0 */
  bnez s3, 3f               /* implemented after an unimplemented one */
  addi s2, s2, 1
  jr a7
2:
  li s3, 1
  jr a7
3:
  pmp_fail 2

/* a0 = expected value of pmpcfg k (s4 = 4k): the bytes of a1 for entries 4k + j < N (s2) */
cfg_expect:
  li a0, 0
  li a2, 0xff
  mv a3, s4
  li a4, 4
1:
  bgeu a3, s2, 2f
  and a5, a1, a2
  or a0, a0, a5
2:
  slli a2, a2, 8
  addi a3, a3, 1
  addi a4, a4, -1
  bnez a4, 1b
  ret

  PMP_HANDLER
