/* f_perf_lat: FP interlock latencies (Floating-point unit page, Stages and latencies and
   Integration; core page, Issue and steering), in hundredths of a cycle per iteration of a
   dependent pattern. Each block runs 8 and 16 iterations; the difference gives 8 iterations
   without the measurement overhead.
   #0 FLW f1; FADD f2, f1: FLW forwards to E1 with latency 2, the next FLW pairs with the FADD
      (200)
   #1 FMADD f8; FSW f8: FPR latency FPU_LAT_FPR = 4 into the store data, the next FMADD pairs
      with the FSW (400)
   #2 FMV.W.X f8, a0; FMV.X.W a0, f8: FPR latency 4 plus GPR latency FPU_LAT_GPR = 2 (600)
   #3 FCVT.S.W f8, a0; FCVT.W.S a0, f8: the same through the converters (600)
   #4 FLT.S a0; ADD a1, a1, a0: GPR latency 2, the next FLT pairs with the ADD (200)
   Measured on npu-control; limits in the test list. */
#include "od_test.h"
#include "od_fp_test.h"

  .option norvc

.macro it_flw
  flw f1, 0(s5)
  fadd.s f2, f1, f3
.endm
.macro it_fsw
  fmadd.s f8, f1, f3, f4
  fsw f8, 4(s5)
.endm
.macro it_mv
  fmv.w.x f8, a0
  fmv.x.w a0, f8
.endm
.macro it_cvt
  fcvt.s.w f8, a0
  fcvt.w.s a0, f8
.endm
.macro it_cmp
  flt.s a0, f1, f3
  add a1, a1, a0
.endm

.macro block it, n
  .balign 8
  csrr t0, mcycle
  .rept \n
  \it
  .endr
  csrr t1, mcycle
  sub t1, t1, t0
.endm

/* result = 100 * (cycles(16) - cycles(8)) / 8 */
.macro lat it
  block \it, 8
  mv s1, t1
  block \it, 16
  sub t1, t1, s1
  li t2, 25
  mul t1, t1, t2
  srli a0, t1, 1
  OD_RESULT a0
.endm

  .text
  .globl main
main:
  OD_FP_INIT
  la s5, buf
  fli f1, ONE
  fli f3, TWO
  fli f4, PZERO
  li a0, 7
  li a1, 0
  lat it_flw
  lat it_fsw
  li a0, 0x3f800000
  lat it_mv
  li a0, 7
  lat it_cvt
  lat it_cmp
  check_eq a1, 24, 1
  check_f f2, THREE, 2
  lw t0, 4(s5)
  check_eq t0, TWO, 3
  OD_PASS

  .data
  .balign 8
buf:
  .word ONE, 0
