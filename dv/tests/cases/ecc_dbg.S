/* ecc_dbg: debug memory accesses of TCM words with ECC errors (+test=dbg +dbg_seq=ecc,
   od_test_dbg_ecc; doc/debug.rst ERR_ECC; doc/tcm.rst, ECC). Builds the buffers of
   ecc_bufs.inc, s2 = xbuf, s3 = ybuf, s4 = ibuf, clears the ECC state, WAIT 1 (the sequence's
   accesses while halted). After the resume, per TCM: ECCCNT = 0x00030002 (corrected: the read
   of w0 / line 0 and the merge of w4 / line 2; uncorrectable: the read of w3 / line 1, the
   merge of w7 / line 3 and its read after the refused write); the record: the first error
   (X w0, corrected) replaced once by the first uncorrectable one (X w3): TCM 1, bank 1,
   requester debug, syndrome 0x0C; no ECCSTAT.UEP. The merged words (core loads): w4 upper
   halfword 0xBEEF over the corrected low half, ITCM line 2 low halfword 0x1234. w7 after the
   debug word write is checked by the sequence's debug read only: the reference model does not
   see debug writes in its ECC map (doc/refmodel.rst, TCM ECC) and would predict a fault. */
#include "od_dbg_test.h"
#include "ecc_bufs.inc"

  .text
  .globl main
main:
  dbg_expect 1
  ecc_bufs_make
  la s2, xbuf
  la s3, ybuf
  la s4, ibuf
  clr_all
  dbg_wait 1
  expect_reg OD_ECCCNT(0), 0x00030002, 10
  expect_reg OD_ECCCNT(1), 0x00030002, 11
  expect_reg OD_ECCCNT(2), 0x00030002, 12
  expect_reg OD_ECCREC, REC(1, 1, 1, 0, 0, SRC_DBG, 0x0C), 13
  expect_reg OD_ECCSTAT, OD_ECCSTAT_CEP, 14
  lw t1, 16(s2)
  check_eq t1, ((ECC_PAT(1, 4) & 0xFFFF) | 0xBEEF0000), 15
  lw t1, 16(s3)
  check_eq t1, ((ECC_PAT(2, 4) & 0xFFFF) | 0xBEEF0000), 17
  lw t1, 16(s4)
  check_eq t1, ((ECC_PAT(0, 4) & 0xFFFF0000) | 0x1234), 19
  dbg_sync 2
  dbg_tail
  OD_PASS

  ecc_bufs_data
