/* dsp_simd: every SIMD ALU operation of custom-0 (doc/isa.rst) on lane-boundary operands,
   including saturation and its V flag (read back through odgprsat), rounding shifts, bit-field
   extract/insert, unary operations, immediate shifts, clip and quantize. Expected values are
   worked out from the specification's definitions. */
#include "od_test.h"

/* V flag of a register (bit n of odgprsat) must be v */
.macro check_v regnum, v, code
  csrr t5, CSR_ODGPRSAT
  srli t5, t5, \regnum
  andi t5, t5, 1
  check_eq t5, \v, \code
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  li s0, 0x7fff8000
  li s1, 0x00017fff
  li s2, 0x80017ffe
  li s3, 0x12345678
  li s4, 0xfedcba98
  li s5, 0x807f0180
  li s6, 0x7f80017f

  add16 a0, s0, s1
  check_eq a0, 0x8000ffff, 1
  check_v 10, 0, 2
  sub16 a0, s0, s1
  check_eq a0, 0x7ffe0001, 3
  adds16 a0, s0, s1
  check_eq a0, 0x7fffffff, 4
  check_v 10, 1, 5
  subs16 a1, s2, s1
  check_eq a1, 0x8000ffff, 6
  check_v 11, 0, 7
  adds16 a0, s3, s4       /* no saturation: V goes back to 0 */
  check_eq a0, 0x11101110, 8
  check_v 10, 0, 9
  add8 a0, s5, s3
  check_eq a0, 0x92b357f8, 10
  sub8 a0, s5, s3
  check_eq a0, 0x6e4bab08, 11
  adds8 a2, s5, s5
  check_eq a2, 0x807f0280, 12
  check_v 12, 1, 13
  subs8 a3, s5, s6
  check_eq a3, 0x807f0080, 14
  check_v 13, 1, 15
  min16 a0, s0, s2
  check_eq a0, 0x80018000, 16
  max16 a0, s0, s2
  check_eq a0, 0x7fff7ffe, 17
  min8 a0, s5, s4
  check_eq a0, 0x80dcba80, 18
  max8 a0, s5, s4
  check_eq a0, 0xfe7f0198, 19
  pkll16 a0, s3, s4
  check_eq a0, 0xba985678, 20
  pkhh16 a0, s3, s4
  check_eq a0, 0xfedc1234, 21
  li t0, 5
  srar16 a0, s2, t0
  check_eq a0, 0xfc000400, 22
  li t0, 15
  srar16 a0, s4, t0
  check_eq a0, 0x0000ffff, 23
  li t0, 4
  srar a0, s4, t0
  check_eq a0, 0xffedcbaa, 24
  srar a0, s3, zero
  check_eq a0, 0x12345678, 25
  li t0, 31
  li t1, 0x80000000
  srar a0, t1, t0
  check_eq a0, 0xffffffff, 26
  /* bit fields: rs2 = {value[31:16], pos[12:8], len[4:0]} */
  li t0, 0x0408
  bfext a0, s4, t0
  check_eq a0, 0xffffffa9, 27
  bfextu a0, s4, t0
  check_eq a0, 0xa9, 28
  li t0, 0x1c04
  bfext a0, s3, t0
  check_eq a0, 0x1, 29
  bfextu a0, s3, zero
  check_eq a0, 0, 30
  li t0, 0xabcd0810
  bfins a0, s3, t0
  check_eq a0, 0x12abcd78, 31
  li t0, 0xabcd1c14       /* len 20 is limited to 16; the field is cut at bit 31 */
  bfins a0, s3, t0
  check_eq a0, 0xd2345678, 32
  li t0, 0x5a5a0004
  bfins a0, s4, t0
  check_eq a0, 0xfedcba9a, 33
  /* unary */
  abs16 a0, s2
  check_eq a0, 0x7fff7ffe, 34
  check_v 10, 0, 35
  li t1, 0x80000000
  abs16 a0, t1
  check_eq a0, 0x7fff0000, 36
  check_v 10, 1, 37
  abs8 a0, s4
  check_eq a0, 0x02244668, 38
  abs8 a4, s5
  check_eq a4, 0x7f7f017f, 39
  check_v 14, 1, 40
  abs a0, s2
  check_eq a0, 0x7ffe8002, 41
  abs a5, t1
  check_eq a5, 0x7fffffff, 42
  check_v 15, 1, 43
  cls a0, s4
  check_eq a0, 6, 44
  cls a0, zero
  check_eq a0, 31, 45
  cls16 a0, s5
  check_eq a0, 6, 46
  cls16 a0, t1
  check_eq a0, 0xf, 47
  cls16 a0, s4
  check_eq a0, 0x00060000, 48
  unpkl8 a0, s5
  check_eq a0, 0x0001ff80, 49
  unpkh8 a0, s5
  check_eq a0, 0xff80007f, 50
  unpkl8u a0, s4
  check_eq a0, 0x00ba0098, 51
  unpkh8u a0, s4
  check_eq a0, 0x00fe00dc, 52
  swap16 a0, s2
  check_eq a0, 0x7ffe8001, 53
  /* immediate shifts */
  slli16 a0, s4, 4
  check_eq a0, 0xedc0a980, 54
  srai16 a0, s4, 4
  check_eq a0, 0xffedfba9, 55
  srari16 a0, s2, 3
  check_eq a0, 0xf0001000, 56
  srari a0, s4, 7
  check_eq a0, 0xfffdb975, 57
  srari a0, s3, 0
  check_eq a0, 0x12345678, 58
  /* clip and quantize */
  li t0, 0x12345
  clipi a0, t0, 15
  check_eq a0, 0x7fff, 59
  check_v 10, 1, 60
  li t0, 0xfff00000
  clipi a0, t0, 15
  check_eq a0, 0xffff8000, 61
  li t0, 1000
  clipi a0, t0, 15
  check_eq a0, 1000, 62
  check_v 10, 0, 63
  li t0, 0xffffff00
  clipui a0, t0, 8
  check_eq a0, 0, 64
  check_v 10, 1, 65
  li t0, 300
  clipui a0, t0, 8
  check_eq a0, 0xff, 66
  li t0, 200
  clipui a0, t0, 8
  check_eq a0, 200, 67
  li t0, 0x7f80
  qnt8 a0, t0, 8
  check_eq a0, 0x7f, 68
  check_v 10, 1, 69
  li t0, 0xffff8081
  qnt8 a0, t0, 8
  check_eq a0, 0xffffff81, 70
  check_v 10, 0, 71
  qnt16 a0, s3, 12
  check_eq a0, 0x7fff, 72
  li t0, 0x00017fff
  qnt16 a0, t0, 1
  check_eq a0, 0x7fff, 73
  /* V of x0 never changes; a load clears V of its destination */
  adds16 zero, s0, s1
  check_v 0, 0, 74
  adds16 a6, s0, s1
  check_v 16, 1, 75
  la t0, word
  lw a6, 0(t0)
  check_v 16, 0, 76
  /* back-to-back dependent SIMD operations in both slots */
  add16 a0, s3, s3
  add16 a1, a0, a0
  sub16 a2, a1, a0
  add8 a3, a2, a2
  check_eq a3, 0x48d058e0, 77
  OD_PASS

  .data
  .balign 4
word:
  .word 1
