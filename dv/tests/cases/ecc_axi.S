/* ecc_axi: TCM words with ECC errors read and partially written through the AXI slave
   (od_test_ecc_axi, +test=ecc_axi; doc/tcm.rst, ECC; doc/axi_slave.rst). The program builds the
   buffers of ecc_bufs.inc, announces them (MODBASE: X, Y, ITCM) and runs three phases; after each
   it polls the counters until they reach the values the specification gives for the test's
   accesses, then checks the record, ECCRECOFF and ECCSTAT:
   1. reads: per TCM one corrected and one uncorrectable code word: ECCCNT[t] = 0x00010001;
      the record: the first error (X w0, corrected) replaced once by the first uncorrectable
      one (X w3): uncorrectable, TCM 1, bank 1, requester AXI slave, syndrome 0x0C;
   2. partial writes: the merge of w4 (corrected) and of w7 (uncorrectable, not written), the
      read back of w7 (still uncorrectable): ECCCNT[t] = 0x00020001; the record: X w7, merge,
      uncorrectable, syndrome 0x05; no ECCSTAT.UEP (the slave is told: SLVERR);
   3. a 4-beat read per Y DTCM and ITCM buffer: one more uncorrectable word each (the corrected
      w0 / line 0 may have been scrubbed by its first read: at most one more corrected). */
#include "ecc_bufs.inc"
#include "fir_axi_mbox.inc"

#define TB_PHASE 0x40

.macro announce sym
  la t6, \sym
  ori t6, t6, TB_MODBASE
  csrw mscratch, t6
.endm

  .text
  .globl main
main:
  clr_all
  ecc_bufs_make
  /* the stores' corrections are not counted: nothing read the words yet */
  expect_reg OD_ECCCNT(0), 0, 1
  expect_reg OD_ECCCNT(1), 0, 2
  expect_reg OD_ECCCNT(2), 0, 3
  announce xbuf
  announce ybuf
  announce ibuf
  /* 1 */
  tb_cmd TB_START, 1
  wait_reg OD_ECCCNT(0), 0x00010001, 100000, 10
  wait_reg OD_ECCCNT(1), 0x00010001, 100000, 11
  wait_reg OD_ECCCNT(2), 0x00010001, 100000, 12
  expect_reg OD_ECCREC, REC(1, 1, 1, 0, 0, SRC_AXI, 0x0C), 13
  la s1, xbuf
  li t1, XBASE - 12
  sub t1, s1, t1
  preg_rd t0, OD_ECCRECOFF
  bne t0, t1, fail14
  expect_reg OD_ECCSTAT, OD_ECCSTAT_CEP, 15
  /* 2 */
  clr_all
  tb_cmd TB_START, 2
  wait_reg OD_ECCCNT(0), 0x00020001, 100000, 20
  wait_reg OD_ECCCNT(1), 0x00020001, 100000, 21
  wait_reg OD_ECCCNT(2), 0x00020001, 100000, 22
  expect_reg OD_ECCREC, REC(1, 1, 1, 0, 1, SRC_AXI, 0x05), 23
  li t1, XBASE - 28
  sub t1, s1, t1
  preg_rd t0, OD_ECCRECOFF
  bne t0, t1, fail24
  expect_reg OD_ECCSTAT, OD_ECCSTAT_CEP, 25
  /* 3 */
  clr_all
  tb_cmd TB_START, 3
  li t4, 100000
1:
  preg_rd t0, OD_ECCCNT(0)
  srli t1, t0, 16
  bnez t1, 2f
  addi t4, t4, -1
  bnez t4, 1b
  OD_FAIL(30)
2:
  li t4, 100000
3:
  preg_rd t0, OD_ECCCNT(2)
  srli t1, t0, 16
  bnez t1, 4f
  addi t4, t4, -1
  bnez t4, 3b
  OD_FAIL(31)
4:
  delay 400
  preg_rd t0, OD_ECCCNT(0)
  srli t1, t0, 16
  check_eq t1, 1, 32
  andi t1, t0, 0x7FF
  sltiu t1, t1, 2
  check_eq t1, 1, 33
  preg_rd t0, OD_ECCCNT(2)
  srli t1, t0, 16
  check_eq t1, 1, 34
  andi t1, t0, 0x7FF
  sltiu t1, t1, 2
  check_eq t1, 1, 35
  expect_reg OD_ECCCNT(1), 0, 36
  OD_PASS
fail14:
  OD_FAIL(14)
fail24:
  OD_FAIL(24)

  ecc_bufs_data
