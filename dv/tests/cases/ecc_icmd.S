/* ecc_icmd: the ECCINIT command of the Y DTCM while the AXI slave reads and writes the Y DTCM
   (od_test_ecc_axi phases 20 and 21; doc/tcm.rst, Initialization engine). The program reserves
   2 KB of Y DTCM for the agent (yreg), starts its random traffic (START 20), and after about
   3,000 cycles announces (PHASE 21) and writes ECCINIT = 4. A FENCE, then a load of yvar (Y
   DTCM, initialized nonzero): the load waits until the TCM grants again, cycle c + 1 + W of a
   command written in cycle c (W = words per bank: 8,192 npu-control, 512 sensor-hub), and reads
   0. Then ECCINIT reads done (bit 10) with nothing running, the traffic runs on for about
   3,000 cycles, STOP; no counter and no record (every word the engine wrote has valid check
   bits). result #0: the cycles from before the ECCINIT store to after the load, minus W (the
   specification: more than 0, and the store, FENCE and load add a few cycles; limit 40). The
   test bench checks the slave's side: no R beat of the Y DTCM while the engine runs, and the
   data against a shadow set to 0 at the command. */
#include "ecc_bufs.inc"
#include "fir_axi_mbox.inc"

#define TB_PHASE 0x40
#ifdef OD_CFG_npu
#define YWORDS 8192
#else
#define YWORDS 512
#endif

  .text
  .globl main
main:
  clr_all
  la t0, yvar
  lw t1, 0(t0)
  check_eq t1, 0x13572468, 1
  tb_region yreg, 2048
  tb_cmd TB_START, 20
  delay 3000
  tb_cmd TB_PHASE, 21
  la s1, yvar
  li t5, PERIPH + OD_ECCINIT
  li t6, 4
  csrr s2, mcycle
  sw t6, 0(t5)
  fence
  lw s4, 0(s1)
  csrr s3, mcycle
  check_eq s4, 0, 2
  sub s3, s3, s2
  li t0, YWORDS
  sub s3, s3, t0
  OD_RESULT s3
  wait_reg OD_ECCINIT, 0x400, 100000, 3
  tb_cmd TB_PHASE, 22
  delay 3000
  tb_cmd TB_STOP
  delay 2000
  expect_reg OD_ECCINIT, 0x400, 4
  expect_reg OD_ECCCNT(0), 0, 5
  expect_reg OD_ECCCNT(1), 0, 6
  expect_reg OD_ECCCNT(2), 0, 7
  expect_reg OD_ECCREC, 0, 8
  /* the Y DTCM is usable again */
  li t0, 0x2468ACE0
  sw t0, 4(s1)
  fence
  lw t1, 4(s1)
  check_eq t1, 0x2468ACE0, 9
  OD_PASS

  .section .ydata, "aw", @progbits
  .balign 8
yvar:
  .word 0x13572468, 0
  .balign 256
yreg:
  .space 2048
