/* perf_dual_issue: sustained dual issue for independent pairs in both slot orders (doc/
   architecture.rst issue rules). Each block is L fetch lines of one pair; it is measured at L = 32
   and L = 64 lines and the difference gives the rate of 64 instructions over the extra 32 lines
   without the measurement overhead. Results, in hundredths of an instruction per cycle:
   #0 ALU;ALU  #1 load;ALU  #2 ALU;load  #3 MUL;ALU  #4 ALU;MUL  #5 store;ALU  #6 ALU;branch
   (not taken). Measured on npu-control. */
#include "od_test.h"

/* 32-bit encodings only: the fetch-line layout below is exact */
  .option norvc

.macro p_alu_alu
  addi a1, a1, 1
  addi a2, a2, 1
.endm
.macro p_ld_alu
  lw a3, 0(s5)
  addi a1, a1, 1
.endm
.macro p_alu_ld
  addi a1, a1, 1
  lw a3, 4(s5)
.endm
.macro p_mul_alu
  mul a3, s6, s6
  addi a1, a1, 1
.endm
.macro p_alu_mul
  addi a1, a1, 1
  mul a3, s6, s6
.endm
.macro p_st_alu
  sw s6, 8(s5)
  addi a1, a1, 1
.endm
.macro p_alu_br
  addi a1, a1, 1
  bne zero, zero, 1f      /* forward, not taken */
1:
.endm

.macro block pair, lines
  .balign 8
  csrr t0, mcycle
  .rept \lines
  \pair
  .endr
  csrr t1, mcycle
  sub t1, t1, t0
.endm

/* result = 100 * 64 instructions / (cycles(64 lines) - cycles(32 lines)) */
.macro rate pair
  block \pair, 32
  mv s1, t1
  block \pair, 64
  sub t1, t1, s1
  li t2, 6400
  divu a0, t2, t1
  OD_RESULT a0
.endm

  .text
  .globl main
main:
  csrwi CSR_ODCFG, 1      /* static prediction: the not-taken branches need no training */
  la s5, buf
  li s6, 3
  rate p_alu_alu
  rate p_ld_alu
  rate p_alu_ld
  rate p_mul_alu
  rate p_alu_mul
  rate p_st_alu
  rate p_alu_br
  csrwi CSR_ODCFG, 0
  OD_PASS

  .data
  .balign 8
buf:
  .space 16
