/* ecc_sat: saturation of the ECC counters (doc/tcm.rst, Error reporting: 16 bits each,
   saturating at 0xFFFF; doc/irq.rst, ECCCNT: any write clears both), reached by reads of the
   AXI slave (od_test_ecc_axi phase 10): an uncorrectable word is never scrubbed, so every read
   of it counts. ITCM line 0 of ibuf: half 1 uncorrectable, one code word per 64-bit beat; X
   and Y DTCM: two uncorrectable words (banks 0 and 1), two per beat. The test bench reads with
   FIXED 16-beat bursts: 65,568 ITCM beats, 65,600 words in each DTCM. The counter never
   decreases while it runs; then ECCCNT[t] = 0xFFFF0000, unchanged after more reads (no wrap),
   and 0 after any write. Corrected counters: a corrected word is scrubbed by its first read
   when its bank is free, and one injection (ECCINJ, armed by the program) makes one corrected
   word, so 65,535 corrected words need 65,535 injections; this is not done here (see
   doc/testplan.rst); the corrected halves are checked to stay 0. */
#include "ecc_bufs.inc"
#include "fir_axi_mbox.inc"

.macro announce sym
  la t6, \sym
  ori t6, t6, TB_MODBASE
  csrw mscratch, t6
.endm

  .text
  .globl main
main:
  clr_all
  la s1, xbuf
  put_w 1, 0
  put_w 1, 1
  put_e 1, 0, 0, 0, 3
  put_e 1, 1, 1, 0, (3 << 8)
  la s1, ybuf
  put_w 2, 0
  put_w 2, 1
  put_e 2, 0, 0, 0, (3 << 16)
  put_e 2, 1, 1, 0, (3 << 24)
  la s1, ibuf
  put_w 0, 0
  put_w 0, 1
  fence
  put_e 0, 1, 0, 1, 3
  announce xbuf
  announce ybuf
  announce ibuf
  tb_cmd TB_START, 10
  /* poll ECCCNT[0] until saturated; the corrected half stays 0 */
  li s2, 0
  li s3, 0xFFFF0000
  li t4, 4000000
1:
  preg_rd t0, OD_ECCCNT(0)
  slli t2, t0, 16
  bnez t2, fail10
  /* never decreasing */
  bltu t0, s2, fail11
  mv s2, t0
  beq t0, s3, 2f
  addi t4, t4, -1
  bnez t4, 1b
  OD_FAIL(12)
2:
  wait_reg OD_ECCCNT(1), 0xFFFF0000, 400000, 13
  wait_reg OD_ECCCNT(2), 0xFFFF0000, 400000, 14
  /* the rest of the test bench's reads (at most 32 code words per counter) */
  delay 3000
  expect_reg OD_ECCCNT(0), 0xFFFF0000, 15
  expect_reg OD_ECCCNT(1), 0xFFFF0000, 16
  expect_reg OD_ECCCNT(2), 0xFFFF0000, 17
  /* any write clears both halves */
  li t5, PERIPH + OD_ECCCNT(0)
  li t6, 0x12345678
  sw t6, 0(t5)
  expect_reg OD_ECCCNT(0), 0, 18
  preg_wr OD_ECCCNT(1), 0xFFFFFFFF
  expect_reg OD_ECCCNT(1), 0, 19
  preg_wr OD_ECCCNT(2), 0
  expect_reg OD_ECCCNT(2), 0, 20
  /* the record: the first error, ITCM line 0 half 1 read by the slave, syndrome 0x0C */
  expect_reg OD_ECCREC, REC(1, 0, 0, 1, 0, SRC_AXI, 0x0C), 21
  OD_PASS
fail10:
  OD_FAIL(10)
fail11:
  OD_FAIL(11)

  ecc_bufs_data
