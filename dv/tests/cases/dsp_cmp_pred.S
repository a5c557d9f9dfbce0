/* dsp_cmp_pred: compares (register and immediate forms) into static flags, flag logic, the
   flag CSR, static predication true and false, dynamic predication on the destination's Z, S,
   V and P flags (plain and inverted, true and false), predicated-off instructions writing
   nothing (register, V flag, pointer, memory), and BRF taken and not taken on static and
   dynamic conditions, forward and backward, including "always". */
#include "od_test.h"

.macro check_flags value, code
  csrr t5, CSR_ODFLAGS
  andi t5, t5, 0xff
  check_eq t5, \value, \code
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  li s0, -5
  li s1, 3
  li s2, 0x80000000
  /* compares: f0..f5 */
  cmpeq 0, s1, s1          /* 1 */
  cmpne 1, s1, s1          /* 0 */
  cmplt 2, s0, s1          /* -5 < 3: 1 */
  cmpge 3, s0, s1          /* 0 */
  cmpltu 4, s0, s1         /* 0xfffffffb < 3: 0 */
  cmpgeu 5, s0, s1         /* 1 */
  check_flags 0x25, 1
  cmpeqi 6, s1, 3          /* 1 */
  cmpnei 7, s1, 3          /* 0 */
  check_flags 0x65, 2
  cmplti 0, s0, -4         /* -5 < -4: 1 */
  cmpgei 1, s0, -5         /* 1 */
  cmpltui 2, s1, -1        /* 3 < 0xffffffff: 1 */
  cmpgeui 3, s2, -16       /* 0x80000000 >= 0xfffffff0: 0 */
  check_flags 0x67, 3
  cmplt 7, s2, zero        /* most negative < 0: 1 */
  check_flags 0xe7, 4
  /* flag logic */
  csrw CSR_ODFLAGS, zero
  flset 0
  flset 1
  flclr 2
  fland 3, 0, 1            /* 1 */
  flor 4, 2, 2             /* 0 */
  flxor 5, 0, 2            /* 1 */
  flandn 6, 0, 1           /* 0 */
  florn 7, 2, 1            /* 0 */
  check_flags 0x2b, 5
  flmov 2, 5               /* 1 */
  flxor 0, 0, 1            /* 0 */
  florn 4, 4, 4            /* 1 */
  check_flags 0x3e, 6
  /* compare result used by a predicated instruction right behind it */
  cmpeq 6, s0, s0
  add16 a0, s1, s1, PRED_F(6)
  check_eq a0, 6, 7

  /* static predication: f1 = 1, f0 = 0 */
  li a0, 100
  add16 a0, s1, s1, PRED_F(1)     /* true */
  check_eq a0, 6, 8
  li a0, 100
  add16 a0, s1, s1, PRED_F(0)     /* false: a0 unchanged */
  check_eq a0, 100, 9
  add16 a0, s1, s1, PRED_NF(0)    /* inverted, true */
  check_eq a0, 6, 10
  li a0, 100
  add16 a0, s1, s1, PRED_NF(1)    /* inverted, false */
  check_eq a0, 100, 11
  /* a predicated-off saturating operation leaves the V flag alone */
  li t0, 0x7fff7fff
  adds16 a1, t0, t0               /* V(a1) = 1 */
  li a1, 0x00010001               /* a li clears V */
  adds16 a1, t0, t0, PRED_F(0)    /* off */
  csrr t5, CSR_ODGPRSAT
  srli t5, t5, 11
  andi t5, t5, 1
  check_eq t5, 0, 12
  check_eq a1, 0x00010001, 13

  /* dynamic predication: the predicate register is the destination */
  li a2, 0
  add16 a2, s1, s1, PRED_Z        /* a2 == 0: true */
  check_eq a2, 6, 14
  add16 a2, s1, s1, PRED_Z        /* a2 == 6: false */
  check_eq a2, 6, 15
  li a2, 0
  add16 a2, s1, s1, PRED_NZ       /* false */
  check_eq a2, 0, 16
  li a3, -1
  sub16 a3, s1, s1, PRED_S        /* negative: true, a3 = 0 */
  check_eq a3, 0, 17
  sub16 a3, s1, s1, PRED_NS       /* not negative: true */
  check_eq a3, 0, 18
  li a3, 7
  add16 a3, s1, s1, PRED_P        /* positive: true */
  check_eq a3, 6, 19
  li a3, 0
  add16 a3, s1, s1, PRED_P        /* zero is not positive: false */
  check_eq a3, 0, 20
  add16 a3, s1, s1, PRED_NP       /* true */
  check_eq a3, 6, 21
  li a3, -8
  add16 a3, s1, s1, PRED_NP       /* negative is not positive: true */
  check_eq a3, 6, 22
  li t0, 0x7fff7fff
  adds16 a4, t0, t0               /* V(a4) = 1 */
  add16 a4, s1, s1, PRED_V        /* true */
  check_eq a4, 6, 23
  add16 a4, s1, s1, PRED_V        /* the previous write did not saturate: false */
  check_eq a4, 6, 24
  li a4, 1
  add16 a4, s1, s1, PRED_NV       /* true */
  check_eq a4, 6, 25
  adds16 a4, t0, t0
  li t1, 0x11111111
  add16 a4, t1, t1, PRED_NV       /* V set: false */
  check_eq a4, 0x7fff7fff, 26
  /* dynamic predicate on a producer in the previous instruction (flags forwarded) */
  li a5, 0
  sub16 a5, s1, s1
  add16 a5, s1, s1, PRED_Z
  check_eq a5, 6, 27

  /* predicated-off AR load and store: no access, no pointer update */
  la s3, buf
  arwr 2, ARSEL_A, s3
  li t0, 4
  arwr 2, ARSEL_M, t0
  li t0, 0x5555
  sw t0, 0(s3)
  li a6, 9
  arlw a6, 2, AM_POSTM, 0, PRED_F(0)    /* off */
  check_eq a6, 9, 28
  arrd a7, 2, ARSEL_A
  bne a7, s3, fail
  arlw a6, 2, AM_POSTM, 0, PRED_F(1)    /* on */
  check_eq a6, 0x5555, 29
  arsw s1, 2, AM_POSTI, -1, PRED_NF(1)  /* off */
  arrd a7, 2, ARSEL_A
  addi t0, s3, 4
  bne a7, t0, fail
  arsw s1, 2, AM_PREI, -1, PRED_F(1)    /* on: back to buf, store 3 */
  lw t0, 0(s3)
  check_eq t0, 3, 30
  li a6, 0
  arlw a6, 2, AM_IDXI, 0, PRED_NZ       /* a6 == 0: false */
  check_eq a6, 0, 31
  arlw a6, 2, AM_IDXI, 0, PRED_Z        /* true */
  check_eq a6, 3, 32

  /* BRF */
  brf zero, 1f                    /* always: jump */
  OD_FAIL(33)
1:
  brf zero, fail, PRED_F(0)       /* not taken */
  brf zero, 2f, PRED_F(1)         /* taken forward */
  OD_FAIL(34)
2:
  brf zero, fail, PRED_NF(1)
  li t1, 0
  brf t1, 3f, PRED_Z              /* rt == 0: taken */
  OD_FAIL(35)
3:
  brf t1, fail, PRED_NZ
  li t1, -3
  brf t1, fail, PRED_P
  brf t1, 4f, PRED_S
  OD_FAIL(36)
4:
  /* backward BRF loop on a dynamic condition: counts down to 0 */
  li t2, 5
  li t3, 0
5:
  addi t3, t3, 2
  addi t2, t2, -1
  brf t2, 5b, PRED_NZ
  check_eq t3, 10, 37
  /* backward BRF loop on a static flag set by a compare */
  li t2, 0
6:
  addi t2, t2, 1
  cmplti 3, t2, 6
  brf zero, 6b, PRED_F(3)
  check_eq t2, 6, 38
  OD_PASS
fail:
  OD_FAIL(99)

  .data
  .balign 8
buf:
  .space 16
