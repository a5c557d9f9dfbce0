/* f_perf_fma: FPU throughput and latency (Floating-point unit page, Stages and latencies; core
   page, Issue and steering). Each block is a number of 4-pair units; it is measured at 8 and
   16 units (32 and 64 fetch lines) and the difference gives the rate of 64 instructions without
   the measurement overhead. Results, in hundredths of an instruction per cycle:
   #0 independent FMADD.S only (slot 1 takes one FP instruction per cycle: 100)
   #1 FMADD;ADDI  #2 ADDI;FMADD  #3 FLW;FADD  #4 FADD;FLW  #5 FSW;FMUL  #6 FMUL;FSW
   (independent pairs of an F instruction and a slot-0 instruction, both orders: dual issue)
   #7 a dependent FMADD.S chain, in hundredths of a cycle per instruction (FPU_LAT_FPR = 4).
   Measured on npu-control; limits in the test list. */
#include "od_test.h"
#include "od_fp_test.h"

/* 32-bit encodings only: the fetch-line layout below is exact */
  .option norvc

/* units of four fetch lines */
.macro u_fma
  fmadd.s f8, f1, f2, f3
  fmadd.s f9, f1, f2, f3
  fmadd.s f10, f1, f2, f3
  fmadd.s f11, f1, f2, f3
  fmadd.s f12, f1, f2, f3
  fmadd.s f13, f1, f2, f3
  fmadd.s f14, f1, f2, f3
  fmadd.s f15, f1, f2, f3
.endm
.macro u_fma_alu
  fmadd.s f8, f1, f2, f3
  addi a1, a1, 1
  fmadd.s f9, f1, f2, f3
  addi a2, a2, 1
  fmadd.s f10, f1, f2, f3
  addi a3, a3, 1
  fmadd.s f11, f1, f2, f3
  addi a4, a4, 1
.endm
.macro u_alu_fma
  addi a1, a1, 1
  fmadd.s f8, f1, f2, f3
  addi a2, a2, 1
  fmadd.s f9, f1, f2, f3
  addi a3, a3, 1
  fmadd.s f10, f1, f2, f3
  addi a4, a4, 1
  fmadd.s f11, f1, f2, f3
.endm
.macro u_flw_fadd
  flw f16, 0(s5)
  fadd.s f8, f1, f2
  flw f17, 4(s5)
  fadd.s f9, f1, f2
  flw f18, 8(s5)
  fadd.s f10, f1, f2
  flw f19, 12(s5)
  fadd.s f11, f1, f2
.endm
.macro u_fadd_flw
  fadd.s f8, f1, f2
  flw f16, 0(s5)
  fadd.s f9, f1, f2
  flw f17, 4(s5)
  fadd.s f10, f1, f2
  flw f18, 8(s5)
  fadd.s f11, f1, f2
  flw f19, 12(s5)
.endm
.macro u_fsw_fmul
  fsw f1, 16(s5)
  fmul.s f8, f1, f2
  fsw f2, 20(s5)
  fmul.s f9, f1, f2
  fsw f3, 24(s5)
  fmul.s f10, f1, f2
  fsw f4, 28(s5)
  fmul.s f11, f1, f2
.endm
.macro u_fmul_fsw
  fmul.s f8, f1, f2
  fsw f1, 16(s5)
  fmul.s f9, f1, f2
  fsw f2, 20(s5)
  fmul.s f10, f1, f2
  fsw f3, 24(s5)
  fmul.s f11, f1, f2
  fsw f4, 28(s5)
.endm
.macro u_chain
  fmadd.s f8, f8, f1, f4
  fmadd.s f8, f8, f1, f4
  fmadd.s f8, f8, f1, f4
  fmadd.s f8, f8, f1, f4
  fmadd.s f8, f8, f1, f4
  fmadd.s f8, f8, f1, f4
  fmadd.s f8, f8, f1, f4
  fmadd.s f8, f8, f1, f4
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

/* result = 100 * 64 instructions / (cycles(16 units) - cycles(8 units)) */
.macro rate unit
  block \unit, 8
  mv s1, t1
  block \unit, 16
  sub t1, t1, s1
  li t2, 6400
  divu a0, t2, t1
  OD_RESULT a0
.endm

/* result = 100 * (cycles(16 units) - cycles(8 units)) / 64 instructions */
.macro latency unit
  block \unit, 8
  mv s1, t1
  block \unit, 16
  sub t1, t1, s1
  li t2, 100
  mul t1, t1, t2
  srli a0, t1, 6
  OD_RESULT a0
.endm

  .text
  .globl main
main:
  OD_FP_INIT
  la s5, buf
  fli f1, ONE
  fli f2, TWO
  fli f3, THREE
  fli f4, PZERO
  rate u_fma
  rate u_fma_alu
  rate u_alu_fma
  rate u_flw_fadd
  rate u_fadd_flw
  rate u_fsw_fmul
  rate u_fmul_fsw
  fmv.s f8, f1
  latency u_chain
  /* the chain computed 1 x 1 + 0 throughout */
  check_f f8, ONE, 1
  OD_PASS

  .data
  .balign 8
buf:
  .word ONE, TWO, THREE, 0
  .space 16
