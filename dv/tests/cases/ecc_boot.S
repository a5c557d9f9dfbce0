/* ecc_boot: the program of od_test_ecc_boot (+test=ecc_boot): ecc_init_i = 1 at the reset
   release, the core halted on reset, the image loaded through the AXI slave after the
   initialization engines (doc/tcm.rst, Initialization engine). The program checks ECCINIT:
   done for the three TCMs (bits 10:8), none running; no counter, no record, no status bit;
   and that its initialized data (xvar, yvar, ivar in ITCM) arrived through the slave. */
#include "ecc_bufs.inc"

  .text
  .globl main
main:
  expect_reg OD_ECCINIT, 0x700, 1
  expect_reg OD_ECCCNT(0), 0, 2
  expect_reg OD_ECCCNT(1), 0, 3
  expect_reg OD_ECCCNT(2), 0, 4
  expect_reg OD_ECCREC, 0, 5
  expect_reg OD_ECCSTAT, 0, 6
  la t0, xvar
  lw t1, 0(t0)
  check_eq t1, 0x0BADF00D, 7
  la t0, yvar
  lw t1, 0(t0)
  check_eq t1, 0x600DCAFE, 8
  la t0, ivar
  lw t1, 0(t0)
  check_eq t1, 0x1CEB00DA, 9
  /* words the image does not set read 0 (written by the engines) */
  la t0, xzero
  lw t1, 0(t0)
  check_eq t1, 0, 10
  OD_PASS

  .data
  .balign 8
xvar:
  .word 0x0BADF00D
  .bss
  .balign 8
xzero:
  .space 8
  .section .ydata, "aw", @progbits
  .balign 8
yvar:
  .word 0x600DCAFE
  .section .idata, "aw", @progbits
  .balign 8
ivar:
  .word 0x1CEB00DA
