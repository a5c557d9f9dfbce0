/* loop_setup_close: the cost of LPSETUP and LPSETUPI whose body ends close to them, and of a
   count of zero (doc/hwloop.rst, Loop setup; doc/isa.rst, Further rules). The specification's
   figure: a setup whose body's last parcel (end - 2) is fewer than five fetch lines after the
   setup's line ({pc[2:1], 0} + offset < 42) costs three cycles beyond its issue slot (the body
   start issues at t + 4), and so does a setup with a count of zero, far or close (the
   instruction at end issues at t + 4), for LPSETUP and LPSETUPI, loop 0 and loop 1, and for an
   inner setup inside the body of an outer loop; the back edges of the loop cost nothing.
   Each figure: 100 x (cycles of the loop block - cycles of its straight-line reference) / setups,
   over NREP calls (loop_setup.inc), hundredths of a cycle per setup, every one = 300:
     #0..#4   LPSETUP, loop 0, count 3 (x[rs1]), setup at halfword 0, body end 0, 1, 2, 3, 4
              lines past the setup's line (offsets 8, 16, 24, 32, 40)
     #5..#9   the same with LPSETUPI, loop 1, count 3
     #10..#12 LPSETUP at the boundary of the rule, close: setup at halfword 2 with offset 36,
              halfword 1 with offset 38, halfword 0 with offset 40
     #13..#15 the same with LPSETUPI
     #16, #17 LPSETUP with x[rs1] = 0 (skip), body close (offset 16) and far (offset 48)
     #18, #19 LPSETUPI with count 0, body close and far
     #20      inner LPSETUP (loop 0, count 2, x[rs1]) at halfword 2 with offset 16, inside an outer
              loop (LPSETUP, loop 1, count 4, body far): per inner setup
     #21      the same with an inner LPSETUPI
   Every block's increments are checked (failure codes 10 to 59); the scoreboard checks every
   retired instruction against the model. */
#include "od_test.h"

  .option norvc
  .option norelax

#include "loop_setup.inc"

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  lp_fig m0_0, r_0, LP_EXP(3, 0, 1, 0), 10
  lp_fig m0_1, r_1, LP_EXP(3, 0, 3, 0), 12
  lp_fig m0_2, r_2, LP_EXP(3, 0, 5, 0), 14
  lp_fig m0_3, r_3, LP_EXP(3, 0, 7, 0), 16
  lp_fig m0_4, r_4, LP_EXP(3, 0, 9, 0), 18
  lp_fig m1_0, r_0, LP_EXP(3, 0, 1, 0), 20
  lp_fig m1_1, r_1, LP_EXP(3, 0, 3, 0), 22
  lp_fig m1_2, r_2, LP_EXP(3, 0, 5, 0), 24
  lp_fig m1_3, r_3, LP_EXP(3, 0, 7, 0), 26
  lp_fig m1_4, r_4, LP_EXP(3, 0, 9, 0), 28
  lp_fig m0_b36, r_b36, LP_EXP(3, 2, 8, 0), 30
  lp_fig m0_b38, r_b38, LP_EXP(3, 1, 8, 1), 32
  lp_fig m0_b40, r_4, LP_EXP(3, 0, 9, 0), 34
  lp_fig m1_b36, r_b36, LP_EXP(3, 2, 8, 0), 36
  lp_fig m1_b38, r_b38, LP_EXP(3, 1, 8, 1), 38
  lp_fig m1_b40, r_4, LP_EXP(3, 0, 9, 0), 40
  lp_fig m0_z3, r_z, LP_EXP(0, 0, 3, 0), 42
  lp_fig m0_z11, r_z, LP_EXP(0, 0, 11, 0), 44
  lp_fig m1_z3, r_z, LP_EXP(0, 0, 3, 0), 46
  lp_fig m1_z11, r_z, LP_EXP(0, 0, 11, 0), 48
  lp_fig mi0, ri, LP_INNER_EXP(4, 2, 3), 50, 4
  lp_fig mi1, ri, LP_INNER_EXP(4, 2, 3), 52, 4
  OD_PASS

  LP_FIG_SUB

  lp_m m0_0, 0, 3, 0, 1, 0
  lp_m m0_1, 0, 3, 0, 3, 0
  lp_m m0_2, 0, 3, 0, 5, 0
  lp_m m0_3, 0, 3, 0, 7, 0
  lp_m m0_4, 0, 3, 0, 9, 0
  lp_m m1_0, 1, 3, 0, 1, 0
  lp_m m1_1, 1, 3, 0, 3, 0
  lp_m m1_2, 1, 3, 0, 5, 0
  lp_m m1_3, 1, 3, 0, 7, 0
  lp_m m1_4, 1, 3, 0, 9, 0
  lp_r r_0, 3, 0, 1, 0
  lp_r r_1, 3, 0, 3, 0
  lp_r r_2, 3, 0, 5, 0
  lp_r r_3, 3, 0, 7, 0
  lp_r r_4, 3, 0, 9, 0
  lp_m m0_b36, 0, 3, 2, 8, 0
  lp_m m0_b38, 0, 3, 1, 8, 1
  lp_m m0_b40, 0, 3, 0, 9, 0
  lp_m m1_b36, 1, 3, 2, 8, 0
  lp_m m1_b38, 1, 3, 1, 8, 1
  lp_m m1_b40, 1, 3, 0, 9, 0
  lp_r r_b36, 3, 2, 8, 0
  lp_r r_b38, 3, 1, 8, 1
  lp_m m0_z3, 0, 0, 0, 3, 0
  lp_m m0_z11, 0, 0, 0, 11, 0
  lp_m m1_z3, 1, 0, 0, 3, 0
  lp_m m1_z11, 1, 0, 0, 11, 0
  lp_r r_z, 0, 0, 3, 0
  lp_inner_m mi0, 0, 4, 2, 3
  lp_inner_m mi1, 1, 4, 2, 3
  lp_inner_r ri, 4, 2, 3
