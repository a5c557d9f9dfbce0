/* dsp_ar_stores: address-register stores of every width in every addressing mode into Y DTCM,
   ITCM and X DTCM, read back with RV loads: modulo fills of circular buffers with an odd
   element count, forward (words) and backward (words, negative modifier), a byte walk with an
   odd base and odd length, and GPR-indexed stores with positive and negative indices.
   Pointers are read back with ARRD. */
#include "od_test.h"

.macro check_ptr ar, sym, code
  arrd t5, \ar, ARSEL_A
  check_eq_addr t5, \sym, \code
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  /* AR1 in Y DTCM, linear, m = 4 */
  la s0, ybuf
  arwr 1, ARSEL_A, s0
  li t0, 4
  arwr 1, ARSEL_M, t0
  li a0, 0x11223344
  arsw a0, 1, AM_POSTM           /* [0], a = 4 */
  li a0, 0x55667788
  arsw a0, 1, AM_POSTI, 2        /* [4], a = 12 */
  li a0, 0x99aabbcc
  arsw a0, 1, AM_PREM            /* a = 16, [16] */
  li a0, 0xddeeff00
  arsw a0, 1, AM_PREI, -2        /* a = 8, [8] */
  li a0, 0x0badf00d
  arsw a0, 1, AM_IDXI, 5         /* [28] */
  li t1, 16
  li a0, 0x600dcafe
  arsw.x a0, 1, t1               /* [24] */
  li a0, 0xa1
  arsb a0, 1, AM_POSTI, 3        /* byte [8], a = 11 */
  li a0, 0xb2
  arsb a0, 1, AM_POSTM           /* byte [11], a = 15 */
  li a0, 0xc3
  arsb a0, 1, AM_PREI, -5        /* a = 10, byte [10] */
  li a0, 0xd4d4
  arsh a0, 1, AM_IDXI, 3         /* halfword [16] */
  arsh a0, 1, AM_POSTM, 0, PRED_NF(0)   /* f0 = 0: executes, halfword [10], a = 14 */
  li a0, 0xe5e5
  arsh a0, 1, AM_POSTM           /* halfword [14], a = 18 */
  li a0, 0xf6f6
  arsh a0, 1, AM_PREI, -2        /* a = 14, halfword [14] */
  li t2, -14
  li a0, 0x1717
  arsh.x a0, 1, t2               /* halfword [0] */
  check_ptr 1, ybuf + 14, 1
  lw a1, 0(s0)
  check_eq a1, 0x11221717, 2
  lw a1, 4(s0)
  check_eq a1, 0x55667788, 3
  lw a1, 8(s0)
  check_eq a1, 0xd4d4ffa1, 4
  lw a1, 12(s0)
  check_eq a1, 0xf6f60000, 5
  lw a1, 16(s0)
  check_eq a1, 0x99aad4d4, 6
  lw a1, 24(s0)
  check_eq a1, 0x600dcafe, 7
  lw a1, 28(s0)
  check_eq a1, 0x0badf00d, 8

  /* ITCM through an address register */
  la s1, ibuf
  arwr 2, ARSEL_A, s1
  li t0, 2
  arwr 2, ARSEL_M, t0
  li a0, 0x76543210
  arsw a0, 2, AM_IDXI, 1
  li a0, 0xabcd
  arsh a0, 2, AM_POSTM
  li a0, 0x99
  arsb a0, 2, AM_PREM            /* a = ibuf + 4, byte there */
  lw a1, 0(s1)
  check_eq a1, 0x0000abcd, 9
  lw a1, 4(s1)
  check_eq a1, 0x76543299, 10

  /* X DTCM circular fill: base xbuf+4, 5 words, forward */
  la t0, xbuf + 4
  arwr 3, ARSEL_A, t0
  arwr 3, ARSEL_B, t0
  li t0, 20
  arwr 3, ARSEL_L, t0
  li t0, 4
  arwr 3, ARSEL_M, t0
  li a0, 1
1:
  arsw a0, 3, AM_POSTM
  addi a0, a0, 1
  li t0, 9
  bne a0, t0, 1b
  check_ptr 3, xbuf + 16, 11
  la s2, xbuf + 4
  lw a1, 0(s2)
  check_eq a1, 6, 12
  lw a1, 4(s2)
  check_eq a1, 7, 13
  lw a1, 8(s2)
  check_eq a1, 8, 14
  lw a1, 12(s2)
  check_eq a1, 4, 15
  lw a1, 16(s2)
  check_eq a1, 5, 16
  lw a1, -4(s2)
  check_eq a1, 0, 17             /* below the buffer: untouched */
  lw a1, 20(s2)
  check_eq a1, 0, 18             /* above the buffer: untouched */

  /* backward: base xbuf+32, 3 words, m = -4, start at the last word */
  la t0, xbuf + 32
  arwr 4, ARSEL_B, t0
  la t0, xbuf + 40
  arwr 4, ARSEL_A, t0
  li t0, 12
  arwr 4, ARSEL_L, t0
  li t0, -4
  arwr 4, ARSEL_M, t0
  li a0, 10
  arsw a0, 4, AM_POSTM           /* [40] */
  li a0, 11
  arsw a0, 4, AM_POSTM           /* [36] */
  li a0, 12
  arsw a0, 4, AM_POSTM           /* [32] */
  li a0, 13
  arsw a0, 4, AM_POSTM           /* wraps: [40] */
  check_ptr 4, xbuf + 36, 19
  la s3, xbuf + 32
  lw a1, 0(s3)
  check_eq a1, 12, 20
  lw a1, 4(s3)
  check_eq a1, 11, 21
  lw a1, 8(s3)
  check_eq a1, 13, 22

  /* bytes: base xbuf+49 (odd), length 5, step 2 */
  la t0, xbuf + 49
  arwr 5, ARSEL_A, t0
  arwr 5, ARSEL_B, t0
  li t0, 5
  arwr 5, ARSEL_L, t0
  li a0, 0x10
2:
  arsb a0, 5, AM_POSTI, 2
  addi a0, a0, 1
  li t0, 0x16
  bne a0, t0, 2b
  check_ptr 5, xbuf + 51, 23
  la s4, xbuf + 48
  lw a1, 0(s4)
  check_eq a1, 0x11131500, 24    /* bytes 48..51: 0, 0x15, 0x13, 0x11 */
  lw a1, 4(s4)
  check_eq a1, 0x00001214, 25    /* bytes 52..55: 0x14, 0x12, 0, 0 */
  OD_PASS

  .data
  .balign 8
xbuf:
  .space 64

  .section .ydata, "aw", @progbits
  .balign 8
ybuf:
  .space 64

  .section .idata, "aw", @progbits
  .balign 8
ibuf:
  .space 16
