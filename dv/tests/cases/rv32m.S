/* rv32m: every M-extension instruction on corner operands, including division by zero
   (quotient -1 / all ones, remainder = dividend) and signed overflow (-2^31 / -1 gives -2^31,
   remainder 0), with results consumed right away (multiplier latency, divider occupancy) and a
   divide followed by independent work. User-level code. */
#include "od_test.h"
  .text
  .globl main
main:
  li s0, 0x80000000
  li s1, 0x7fffffff
  li s2, -1
  li s3, 0x12345678
  li s4, 0x9abcdef0
  li s5, 7
  li s6, -7

  mul a0, s3, s4
  check_eq a0, 0x242d2080, 1
  mulh a0, s3, s4
  check_eq a0, 0xf8cc93d6, 2
  mulhu a0, s3, s4
  check_eq a0, 0x0b00ea4e, 3
  mulhsu a0, s4, s3
  check_eq a0, 0xf8cc93d6, 4
  mulhsu a0, s3, s4
  check_eq a0, 0x0b00ea4e, 5
  mul a0, s0, s2
  check_eq a0, 0x80000000, 6
  mulh a0, s0, s0
  check_eq a0, 0x40000000, 7
  mulhu a0, s2, s2
  check_eq a0, 0xfffffffe, 8
  mulh a0, s2, s2
  check_eq a0, 0, 9
  mulhsu a0, s2, s2
  check_eq a0, 0xffffffff, 10

  div a0, s6, s5
  check_eq a0, -1, 11
  rem a0, s6, s5
  check_eq a0, 0, 12
  li t0, -20
  li t1, 6
  div a0, t0, t1
  check_eq a0, -3, 13
  rem a0, t0, t1
  check_eq a0, -2, 14
  divu a0, t0, t1
  check_eq a0, 0x2aaaaaa7, 15
  remu a0, t0, t1
  check_eq a0, 2, 16
  /* division by zero */
  div a0, s3, zero
  check_eq a0, -1, 17
  divu a0, s3, zero
  check_eq a0, 0xffffffff, 18
  rem a0, s3, zero
  check_eq a0, 0x12345678, 19
  remu a0, s4, zero
  check_eq a0, 0x9abcdef0, 20
  /* signed overflow */
  div a0, s0, s2
  check_eq a0, 0x80000000, 21
  rem a0, s0, s2
  check_eq a0, 0, 22
  divu a0, s0, s2
  check_eq a0, 0, 23
  remu a0, s0, s2
  check_eq a0, 0x80000000, 24

  /* back-to-back dependent multiplies */
  li a0, 3
  mul a0, a0, a0
  mul a0, a0, a0
  mul a0, a0, a0
  check_eq a0, 6561, 25
  /* multiply result used as an address */
  la s7, tbl
  li t0, 2
  li t1, 4
  mul t2, t0, t1
  add t2, t2, s7
  lw a0, 0(t2)
  check_eq a0, 0x33, 26
  /* divide, then independent ALU work, then the dependent use */
  li t0, 1000
  li t1, 7
  divu a1, t0, t1
  addi a2, zero, 1
  addi a3, zero, 2
  add a4, a2, a3
  addi a1, a1, 1
  check_eq a1, 143, 27
  check_eq a4, 3, 28
  /* divide whose result is overwritten before use (WAW), and x0 destination */
  div a5, s3, s5
  li a5, 9
  div zero, s3, s5
  check_eq a5, 9, 29
  /* divides and multiplies next to independent ALU work: whatever the bundle boundaries,
     both orders pair */
  .balign 8
  addi t3, zero, 7
  div t4, s3, s5
  addi t6, zero, 9
  div t4, s3, s5
  mul t5, s3, s5
  addi t6, zero, 9
  add t3, t3, t6
  check_eq t3, 16, 31
  check_eq t4, 0x0299c335, 32
  /* a chain of divides */
  li a0, 0x7fffffff
  li t1, 3
  divu a0, a0, t1
  divu a0, a0, t1
  divu a0, a0, t1
  check_eq a0, 0x04bda12f, 30
  OD_PASS

  .section .rodata
  .balign 4
tbl:
  .word 0x11, 0x22, 0x33, 0x44
