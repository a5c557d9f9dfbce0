/* dbg_reset_mix: the program of the mixed reset test of the debug port (doc/debug.rst, Resets),
   with the debug sequence reset_mix (od_test_dbg_reset_mix). The sequence resets the core many
   times; every run starts at the boot address and sets, before its first point:
     s0, s1 = dbg_rm_xblk, dbg_rm_yblk: blocks of 64 words in X and Y DTCM that only the debug
              port writes (word i of the X block holds 0x2C000000 + i, of the Y block 0x3C000000
              + i in the image)
     s2 = 0x80002000, a block of 64 words in AXI space that only the debug port writes
     s3 = 0x5EC0C0DE
   The three blocks are announced as reserved regions (od_axi_mbox REGION and SIZE commands
   through mscratch), so the debug predictor does not predict reads there: the sequence checks
   them itself.
     SYNC 1   then work (dbg_work: loads and stores in X and Y DTCM) in a loop while a7 is 0
   The sequence ends the test: it halts the core, sets a7 (GPR window) and resumes; the loop
   ends after its current pass. */
#include "od_dbg_test.h"

#define AXIC_REGION 0x01
#define AXIC_SIZE   0x02
#define BLK_BYTES   256
#define AXI_BLK     0x80002000

.macro reserve reg
  ori t0, \reg, AXIC_REGION
  csrw mscratch, t0
  li t0, BLK_BYTES | AXIC_SIZE
  csrw mscratch, t0
.endm

  .text
  .globl main
main:
  la s0, dbg_rm_xblk
  la s1, dbg_rm_yblk
  li s2, AXI_BLK
  li s3, 0x5EC0C0DE
  reserve s0
  reserve s1
  reserve s2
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
  .data
  .balign BLK_BYTES
  .globl dbg_rm_xblk
dbg_rm_xblk:
  .set i, 0
  .rept BLK_BYTES / 4
  .word 0x2C000000 + i
  .set i, i + 1
  .endr

  .section .ydata, "aw", @progbits
  .balign BLK_BYTES
  .globl dbg_rm_yblk
dbg_rm_yblk:
  .set i, 0
  .rept BLK_BYTES / 4
  .word 0x3C000000 + i
  .set i, i + 1
  .endr
