/* loop_setup_far: the cost of LPSETUP and LPSETUPI whose body ends far from them (doc/hwloop.rst,
   Loop setup; doc/isa.rst, Further rules). The specification's figure: a setup whose body's last
   parcel (end - 2) is at least five fetch lines after the setup's line
   ({pc[2:1], 0} + offset >= 42) costs nothing beyond its issue slot, for LPSETUP and LPSETUPI,
   loop 0 and loop 1, and for an inner setup inside the body of an outer loop; the first back edge
   of the new loop and every later one cost nothing either.
   Each figure: 100 x (cycles of the loop block - cycles of its straight-line reference) / setups,
   over NREP calls (loop_setup.inc), hundredths of a cycle per setup, every one = 0:
     #0..#2   LPSETUP, loop 0, count 3 (x[rs1]), setup at halfword 0, body end 5, 6, 7 lines
              past the setup's line (offsets 48, 56, 64)
     #3..#5   the same with LPSETUPI, loop 1, count 3
     #6..#8   LPSETUP at the boundary of the rule, far: setup at halfword 3 with offset 36,
              halfword 2 with offset 38, halfword 1 with offset 40
     #9..#11  the same with LPSETUPI
     #12      inner LPSETUP (loop 0, count 2, x[rs1]) at halfword 2 with offset 40, inside an outer
              loop (LPSETUP, loop 1, count 4, body far): per inner setup
     #13      the same with an inner LPSETUPI
   Every block's increments are checked (failure codes 10 to 49); the scoreboard checks every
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
  lp_fig m0_5, r_5, LP_EXP(3, 0, 11, 0), 10
  lp_fig m0_6, r_6, LP_EXP(3, 0, 13, 0), 12
  lp_fig m0_7, r_7, LP_EXP(3, 0, 15, 0), 14
  lp_fig m1_5, r_5, LP_EXP(3, 0, 11, 0), 16
  lp_fig m1_6, r_6, LP_EXP(3, 0, 13, 0), 18
  lp_fig m1_7, r_7, LP_EXP(3, 0, 15, 0), 20
  lp_fig m0_b36, r_b36, LP_EXP(3, 3, 8, 0), 22
  lp_fig m0_b38, r_b38, LP_EXP(3, 2, 8, 1), 24
  lp_fig m0_b40, r_b40, LP_EXP(3, 1, 9, 0), 26
  lp_fig m1_b36, r_b36, LP_EXP(3, 3, 8, 0), 28
  lp_fig m1_b38, r_b38, LP_EXP(3, 2, 8, 1), 30
  lp_fig m1_b40, r_b40, LP_EXP(3, 1, 9, 0), 32
  lp_fig mi0, ri, LP_INNER_EXP(4, 2, 9), 34, 4
  lp_fig mi1, ri, LP_INNER_EXP(4, 2, 9), 36, 4
  OD_PASS

  LP_FIG_SUB

  lp_m m0_5, 0, 3, 0, 11, 0
  lp_m m0_6, 0, 3, 0, 13, 0
  lp_m m0_7, 0, 3, 0, 15, 0
  lp_m m1_5, 1, 3, 0, 11, 0
  lp_m m1_6, 1, 3, 0, 13, 0
  lp_m m1_7, 1, 3, 0, 15, 0
  lp_r r_5, 3, 0, 11, 0
  lp_r r_6, 3, 0, 13, 0
  lp_r r_7, 3, 0, 15, 0
  lp_m m0_b36, 0, 3, 3, 8, 0
  lp_m m0_b38, 0, 3, 2, 8, 1
  lp_m m0_b40, 0, 3, 1, 9, 0
  lp_m m1_b36, 1, 3, 3, 8, 0
  lp_m m1_b38, 1, 3, 2, 8, 1
  lp_m m1_b40, 1, 3, 1, 9, 0
  lp_r r_b36, 3, 3, 8, 0
  lp_r r_b38, 3, 2, 8, 1
  lp_r r_b40, 3, 1, 9, 0
  lp_inner_m mi0, 0, 4, 2, 9
  lp_inner_m mi1, 1, 4, 2, 9
  lp_inner_r ri, 4, 2, 9
