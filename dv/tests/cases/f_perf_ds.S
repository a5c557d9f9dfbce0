/* f_perf_ds: FDIV.S and FSQRT.S fixed latency (Floating-point unit page, Stages and latencies,
   and Divide and square root protocol): FPU_DS_CYCLES = 30 cycles in E1 for every operand; a
   new one starts in the cycle after the previous one left E1 (independent: 30 cycles apart);
   a dependent instruction enters E1 4 cycles after the last E1 cycle (dependent: 33 cycles
   apart). Each block is measured with 4 and 8 instructions and the difference gives the
   spacing without the measurement overhead. Results, in hundredths of a cycle per instruction:
   #0 independent FDIV.S  #1 dependent FDIV.S  #2 independent FSQRT.S  #3 dependent FSQRT.S
   #4 independent FDIV.S on subnormal, infinite and NaN operands (the same 30 cycles)
   Measured on npu-control; limits in the test list. */
#include "od_test.h"
#include "od_fp_test.h"

  .option norvc

.macro u_div
  fdiv.s f8, f1, f2
  fdiv.s f9, f1, f2
.endm
.macro u_div_dep
  fdiv.s f10, f10, f1
  fdiv.s f10, f10, f1
.endm
.macro u_sqrt
  fsqrt.s f8, f3
  fsqrt.s f9, f3
.endm
.macro u_sqrt_dep
  fsqrt.s f11, f11
  fsqrt.s f11, f11
.endm
.macro u_div_special
  fdiv.s f8, f5, f6
  fdiv.s f9, f7, f5
.endm

.macro block unit, n
  .balign 8
  csrr t0, mcycle
  .rept \n
  \unit
  .endr
  csrr t1, mcycle
  sub t1, t1, t0
.endm

/* result = 100 * (cycles(4 units) - cycles(2 units)) / 4 instructions */
.macro spacing unit
  block \unit, 2
  mv s1, t1
  block \unit, 4
  sub t1, t1, s1
  li t2, 25
  mul a0, t1, t2
  OD_RESULT a0
.endm

  .text
  .globl main
main:
  OD_FP_INIT
  fli f1, ONE
  fli f2, THREE
  fli f3, TWO
  fli f5, MINS
  fli f6, PINF
  fli f7, CNAN
  fli f10, THREE
  fli f11, ONE
  spacing u_div
  spacing u_div_dep
  spacing u_sqrt
  spacing u_sqrt_dep
  spacing u_div_special
  check_f f10, THREE, 1
  check_f f11, ONE, 2
  check_f f8, PZERO, 3
  check_f f9, CNAN, 4
  OD_PASS
