/* dbg_reset_access: the program of the debug-reset sweeps over debug memory accesses
   (doc/debug.rst, Resets), with the debug sequences reset_tcm_wr (od_test_dbg_reset_tcm_wr)
   and reset_axi_rd (od_test_dbg_reset_axi_rd). Three blocks of 64 words that only the debug
   port writes, one in each TCM: dbg_ra_iblk in ITCM (every word 0x1A2B3C4D), dbg_ra_xblk in X
   DTCM (0x2A3B4C5D) and dbg_ra_yblk in Y DTCM (0x3A4B5C6D). The program announces each block
   as a reserved region (od_axi_mbox REGION and SIZE commands through mscratch), so the debug
   predictor does not predict reads there: the sequence checks them itself.
     a4, a5, a6 = dbg_ra_iblk, dbg_ra_xblk, dbg_ra_yblk
     SYNC 1   then work (dbg_work: loads and stores in X and Y DTCM, fetch from ITCM) in a loop
              while a7 is 0
   The sequence ends the test: it halts the core, sets a7 (GPR window) and resumes; the loop
   ends after its current pass. */
#include "od_dbg_test.h"

#define AXIC_REGION 0x01
#define AXIC_SIZE   0x02
#define BLK_BYTES   256

.macro reserve reg
  ori t0, \reg, AXIC_REGION
  csrw mscratch, t0
  li t0, BLK_BYTES | AXIC_SIZE
  csrw mscratch, t0
.endm

  .text
  .globl main
main:
  la a4, dbg_ra_iblk
  la a5, dbg_ra_xblk
  la a6, dbg_ra_yblk
  reserve a4
  reserve a5
  reserve a6
  li a7, 0
  dbg_sync 1
1:
  li a0, 8
  call dbg_work
  beqz a7, 1b
  dbg_tail
  OD_PASS

#include "dbg_work.inc"

  /* 256-byte aligned: a reserved region starts at a multiple of 256 (od_axi_mbox) */
  .section .idata, "aw", @progbits
  .balign BLK_BYTES
  .globl dbg_ra_iblk
dbg_ra_iblk:
  .fill BLK_BYTES / 4, 4, 0x1A2B3C4D

  .data
  .balign BLK_BYTES
  .globl dbg_ra_xblk
dbg_ra_xblk:
  .fill BLK_BYTES / 4, 4, 0x2A3B4C5D

  .section .ydata, "aw", @progbits
  .balign BLK_BYTES
  .globl dbg_ra_yblk
dbg_ra_yblk:
  .fill BLK_BYTES / 4, 4, 0x3A4B5C6D
