/* rv32i_alu: every RV32I register-register and register-immediate operation, LUI and AUIPC,
   on corner operands (zero, -1, most negative, shift amounts 0 and 31); each result is checked
   against its value worked out by hand from the ISA. User-level code (QEMU comparison). */
#include "od_test.h"
  .text
  .globl main
main:
  li s0, 0x80000000
  li s1, 0x7fffffff
  li s2, -1
  li s3, 0x12345678
  li s4, 5

  add a0, s0, s2          /* 0x80000000 + -1 */
  check_eq a0, 0x7fffffff, 1
  add a0, s1, s4
  check_eq a0, 0x80000004, 2
  sub a0, s0, s4
  check_eq a0, 0x7ffffffb, 3
  sub a0, zero, s0
  check_eq a0, 0x80000000, 4
  sll a0, s3, s4
  check_eq a0, 0x468acf00, 5
  li t0, 31
  sll a0, s2, t0
  check_eq a0, 0x80000000, 6
  li t0, 33               /* only [4:0] used */
  sll a0, s3, t0
  check_eq a0, 0x2468acf0, 7
  slt a0, s0, s1
  check_eq a0, 1, 8
  slt a0, s1, s0
  check_eq a0, 0, 9
  sltu a0, s0, s1
  check_eq a0, 0, 10
  sltu a0, zero, s2
  check_eq a0, 1, 11
  xor a0, s3, s2
  check_eq a0, 0xedcba987, 12
  srl a0, s0, s4
  check_eq a0, 0x04000000, 13
  sra a0, s0, s4
  check_eq a0, 0xfc000000, 14
  li t0, 31
  sra a0, s0, t0
  check_eq a0, 0xffffffff, 15
  srl a0, s0, t0
  check_eq a0, 1, 16
  or a0, s3, s0
  check_eq a0, 0x92345678, 17
  and a0, s3, s1
  check_eq a0, 0x12345678, 18
  and a0, s3, s4
  check_eq a0, 0, 19

  addi a0, s1, 1
  check_eq a0, 0x80000000, 20
  addi a0, s0, -1
  check_eq a0, 0x7fffffff, 21
  addi a0, zero, -2048
  check_eq a0, 0xfffff800, 22
  addi a0, zero, 2047
  check_eq a0, 0x7ff, 23
  slti a0, s2, 0
  check_eq a0, 1, 24
  slti a0, s4, -1
  check_eq a0, 0, 25
  sltiu a0, s4, -1        /* compares with 0xffffffff */
  check_eq a0, 1, 26
  sltiu a0, zero, 1       /* seqz */
  check_eq a0, 1, 27
  xori a0, s3, -1
  check_eq a0, 0xedcba987, 28
  ori a0, s3, 0x700
  check_eq a0, 0x12345778, 29
  andi a0, s3, -16
  check_eq a0, 0x12345670, 30
  slli a0, s3, 0
  check_eq a0, 0x12345678, 31
  slli a0, s3, 31
  check_eq a0, 0, 32
  srli a0, s2, 31
  check_eq a0, 1, 33
  srai a0, s0, 31
  check_eq a0, 0xffffffff, 34
  srai a0, s1, 4
  check_eq a0, 0x07ffffff, 35

  lui a0, 0xfffff
  check_eq a0, 0xfffff000, 36
  lui a0, 0
  check_eq a0, 0, 37
1:
  auipc a0, 0
  la a1, 1b
  bne a0, a1, fail_auipc
  auipc a0, 0x10
  la a1, 1b
  li t0, 0x10000
  add a1, a1, t0
  addi a1, a1, 16         /* auipc is 16 bytes after the label */
  bne a0, a1, fail_auipc

  /* x0 is never written */
  addi zero, s3, 1
  add zero, s2, s2
  check_eq zero, 0, 40
  /* same source and destination */
  addi s3, s3, 8
  check_eq s3, 0x12345680, 41
  add s3, s3, s3
  check_eq s3, 0x2468ad00, 42
  OD_PASS
fail_auipc:
  OD_FAIL(38)
