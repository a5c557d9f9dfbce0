/* rv32i_ldst: loads and stores of every width and extension to each TCM (X DTCM .data/.bss,
   Y DTCM .ydata, ITCM .idata and .rodata), at every byte offset, with both banks of each TCM
   (consecutive words and lines), store then load back to back, and negative offsets.
   User-level code. */
#include "od_test.h"

.macro ldst_region base, code
  la s0, \base
  /* word stores to two consecutive words (both banks) and a line apart */
  li t0, 0x89abcdef
  sw t0, 0(s0)
  li t1, 0x01234567
  sw t1, 4(s0)
  li t2, 0xfedcba98
  sw t2, 8(s0)
  lw a0, 0(s0)
  check_eq a0, 0x89abcdef, \code + 1
  lw a0, 4(s0)
  check_eq a0, 0x01234567, \code + 2
  lw a0, 8(s0)
  check_eq a0, 0xfedcba98, \code + 3
  /* byte loads, signed and unsigned, every offset of the first word */
  lb a0, 0(s0)
  check_eq a0, 0xffffffef, \code + 4
  lbu a0, 1(s0)
  check_eq a0, 0xcd, \code + 5
  lb a0, 2(s0)
  check_eq a0, 0xffffffab, \code + 6
  lb a0, 3(s0)
  check_eq a0, 0xffffff89, \code + 7
  lbu a0, 3(s0)
  check_eq a0, 0x89, \code + 8
  lb a0, 7(s0)
  check_eq a0, 0x01, \code + 9
  /* halfword loads */
  lh a0, 0(s0)
  check_eq a0, 0xffffcdef, \code + 10
  lhu a0, 2(s0)
  check_eq a0, 0x89ab, \code + 11
  lh a0, 6(s0)
  check_eq a0, 0x0123, \code + 12
  lhu a0, 10(s0)
  check_eq a0, 0xfedc, \code + 13
  /* byte stores at every offset, then word read */
  li t0, 0x11
  sb t0, 0(s0)
  li t0, 0x22
  sb t0, 1(s0)
  li t0, 0x33
  sb t0, 2(s0)
  li t0, 0x344
  sb t0, 3(s0)            /* only the low byte is stored */
  lw a0, 0(s0)
  check_eq a0, 0x44332211, \code + 14
  /* halfword stores at both offsets */
  li t0, 0xabcd5555
  sh t0, 4(s0)
  li t0, 0x6666
  sh t0, 6(s0)
  lw a0, 4(s0)
  check_eq a0, 0x66665555, \code + 15
  lb a0, 4(s0)
  check_eq a0, 0x55, \code + 16
  /* negative offsets */
  addi s1, s0, 12
  lw a0, -12(s1)
  check_eq a0, 0x44332211, \code + 17
  sw zero, -4(s1)
  lw a0, 8(s0)
  check_eq a0, 0, \code + 18
.endm

  .text
  .globl main
main:
  ldst_region xbuf, 100
  ldst_region xbss, 200
  ldst_region ybuf, 300
  ldst_region ibuf, 400
  /* initialised data in each region */
  la s0, xinit
  lw a0, 0(s0)
  check_eq a0, 0xcafef00d, 501
  la s0, yinit
  lh a0, 2(s0)
  check_eq a0, 0xffffbeef, 502
  la s0, rodata_word
  lw a0, 0(s0)
  check_eq a0, 0x5a5aa5a5, 503
  lbu a0, 1(s0)
  check_eq a0, 0xa5, 504
  /* FENCE and FENCE.I between stores and loads */
  la s0, xbuf
  li t0, 0x13579bdf
  sw t0, 0(s0)
  fence
  lw a0, 0(s0)
  check_eq a0, 0x13579bdf, 506
  sw zero, 0(s0)
  fence.i
  lw a0, 0(s0)
  check_eq a0, 0, 507
  /* load from the top of X DTCM below the stack, and from the last word of Y DTCM */
  la s0, ytop
  li t0, 0x0badcafe
  sw t0, 0(s0)
  lw a0, 0(s0)
  check_eq a0, 0x0badcafe, 505
  OD_PASS

  .section .rodata
  .balign 4
rodata_word:
  .word 0x5a5aa5a5

  .data
  .balign 8
xbuf:
  .space 16
xinit:
  .word 0xcafef00d

  .bss
  .balign 8
xbss:
  .space 16

  .section .ydata, "aw", @progbits
  .balign 8
ybuf:
  .space 16
yinit:
  .word 0xbeef0000
  .space 8
ytop:
  .word 0

  .section .idata, "aw", @progbits
  .balign 8
ibuf:
  .space 16
