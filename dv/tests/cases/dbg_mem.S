/* dbg_mem: the memory window of the debug port (doc/debug.rst, Accesses and latency: memory
   accesses), with the debug sequence mem (od_test_dbg_mem). a6 points at mem_tab: ibuf (ITCM),
   xbuf (X DTCM), ybuf (Y DTCM), 16 words each with DBG_PAT(tag, i); iscr, xscr, yscr, 8 words
   each the sequence writes; xblk, 8 words written with auto-increment; patch_fn.
     WAIT 1  (halted) the table is read; every buffer read with every size
     WAIT 2  while the program spins (running): the buffers read again, the scratch words
             written: words 0..3 as words, 4..5 as halfwords, 6..7 as bytes, value
             DBG_SCR(tag, i); AXI space read and written. Then halted: byte 1 of xbuf[0] =
             0xEE, the upper halfword of ybuf[1] = 0xBEEF, ibuf[2] = 0xCAFEF00D; xblk written
             and read back with auto-increment (words, halfwords, bytes); the first instruction
             of patch_fn (li a0, 1, called four times before) replaced by li a0, 2
   The program checks every value, calls patch_fn (a0 must be 2: the loop buffer must not
   serve the old line), and WAIT 3 ends the test. */
#include "od_dbg_test.h"

#define DBG_PAT(tag, i) (((tag) << 24) | ((i) << 16) | ((255 - (i)) << 8) | (((i) * 7) & 255))
#define DBG_SCR(tag, i) (((tag) << 28) | ((i) << 4) | 0x05000000 | (i))

.macro pat_words tag
  .set i, 0
  .rept 16
  .word DBG_PAT(\tag, i)
  .set i, i + 1
  .endr
.endm

.macro chk_scr base, tag, code
  la t0, \base
  .set i, 0
  .rept 8
  lw t1, (4 * i)(t0)
  check_eq t1, DBG_SCR(\tag, i), \code + i
  .set i, i + 1
  .endr
.endm

  .text
  .globl main
main:
  la a6, mem_tab
  dbg_expect 3
  li s3, 4
1:
  call patch_fn
  check_eq a0, 1, 1
  addi s3, s3, -1
  bnez s3, 1b
  dbg_wait 1
  /* the spin of WAIT 2 touches no buffer */
  dbg_wait 2
  chk_scr iscr, 0xA, 10
  chk_scr xscr, 0xB, 20
  chk_scr yscr, 0xC, 30
  la t0, xbuf
  lw t1, 0(t0)
  check_eq t1, ((DBG_PAT(0x58, 0) & 0xFFFF00FF) | 0xEE00), 40
  la t0, ybuf
  lw t1, 4(t0)
  check_eq t1, ((DBG_PAT(0x59, 1) & 0xFFFF) | 0xBEEF0000), 41
  la t0, ibuf
  lw t1, 8(t0)
  check_eq t1, 0xCAFEF00D, 42
  lw t1, 12(t0)
  check_eq t1, DBG_PAT(0x49, 3), 43
  chk_scr xblk, 0xD, 50
  call patch_fn
  check_eq a0, 2, 60
  dbg_wait 3
  dbg_tail
  OD_PASS

  .balign 8
  .globl patch_fn
patch_fn:
  .option push
  .option norvc
  addi a0, zero, 1
  ret
  .option pop

  .section .idata, "aw", @progbits
  .balign 8
ibuf:
  pat_words 0x49
iscr:
  .space 32

  .data
  .balign 8
xbuf:
  pat_words 0x58
xscr:
  .space 32
xblk:
  .space 32
mem_tab:
  .word ibuf, xbuf, ybuf, iscr, xscr, yscr, xblk, patch_fn

  .section .ydata, "aw"
  .balign 8
ybuf:
  pat_words 0x59
yscr:
  .space 32
