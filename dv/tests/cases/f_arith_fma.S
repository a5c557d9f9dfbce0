/* f_arith_fma: FMADD.S, FMSUB.S, FNMSUB.S and FNMADD.S on hand-worked IEEE 754 binary32 cases (F
   specification, IEEE 754-2019): the sign conventions of the four forms, one rounding of the exact
   a x b + c (cases that two roundings get wrong), a product beyond the range that the addend
   brings back, 0 x inf with a quiet NaN addend, inf - inf, exact zero signs in RNE and RDN, tiny
   addends and products, overflow. Every check compares the result bits and the flags the
   instruction raised; the scoreboard compares every record with the reference model, so the
   expected values below are a second, independent source. User level: also compared with QEMU.
   Failure code = number of the check. */
#include "od_test.h"
#include "od_fp_test.h"

  .text
  .globl main
main:
  OD_FP_INIT
  OD_FT_BEGIN

  /* ---- FMADD.S, FMSUB.S, FNMSUB.S, FNMADD.S ---------------------------------------------- */
  ft3 fmadd.s, rne, TWO, THREE, ONE, 0x40e00000, 0
  ft3 fmsub.s, rne, TWO, THREE, ONE, 0x40a00000, 0
  ft3 fnmsub.s, rne, TWO, THREE, ONE, 0xc0a00000, 0
  ft3 fnmadd.s, rne, TWO, THREE, ONE, 0xc0e00000, 0
  /* one rounding: (1 + 2^-12)^2 - 1 = 2^-11 + 2^-24 exactly (two roundings give 2^-11) */
  ft3 fmsub.s, rne, 0x3f800800, 0x3f800800, ONE, 0x3a000400, 0
  ft3 fmadd.s, rne, 0x3f800800, 0x3f800800, NONE, 0x3a000400, 0
  ft3 fnmadd.s, rne, 0x3f800800, 0x3f800800, NONE, 0xba000400, 0
  /* (1 + 2^-23)^2 - (1 + 2^-22) = 2^-46 exactly */
  ft3 fmadd.s, rne, 0x3f800001, 0x3f800001, 0xbf800002, 0x28800000, 0
  /* 2 x max - max: the product beyond the range does not overflow */
  ft3 fmadd.s, rne, MAXF, TWO, NMAXF, MAXF, 0
  ft3 fmadd.s, rne, MAXF, TWO, PZERO, PINF, OFNX
  ft3 fmadd.s, rtz, MAXF, TWO, PZERO, MAXF, OFNX
  ft3 fnmsub.s, rdn, MAXF, TWO, PZERO, NINF, OFNX
  /* invalid: 0 x inf even with a quiet NaN addend; inf - inf */
  ft3 fmadd.s, rne, PZERO, PINF, QNANP, CNAN, FNV
  ft3 fmadd.s, rne, PINF, PZERO, ONE, CNAN, FNV
  ft3 fmadd.s, rne, PINF, ONE, NINF, CNAN, FNV
  ft3 fmsub.s, rne, PINF, ONE, PINF, CNAN, FNV
  ft3 fnmadd.s, rne, PINF, ONE, NINF, CNAN, FNV
  ft3 fmadd.s, rne, PINF, ONE, PINF, PINF, 0
  ft3 fnmsub.s, rne, PINF, ONE, NINF, NINF, 0
  ft3 fmadd.s, rne, ONE, ONE, PINF, PINF, 0
  ft3 fmadd.s, rne, QNANP, ONE, ONE, CNAN, 0
  ft3 fmadd.s, rne, ONE, ONE, QNANP, CNAN, 0
  ft3 fmadd.s, rne, ONE, ONE, SNAN, CNAN, FNV
  ft3 fmadd.s, rne, ONE, SNAN, ONE, CNAN, FNV
  /* exact zeros */
  ft3 fmadd.s, rne, ONE, ONE, NONE, PZERO, 0
  ft3 fmadd.s, rdn, ONE, ONE, NONE, NZERO, 0
  ft3 fnmadd.s, rne, ONE, ONE, NONE, PZERO, 0
  ft3 fnmadd.s, rdn, ONE, ONE, NONE, NZERO, 0
  ft3 fmadd.s, rne, NZERO, ONE, NZERO, NZERO, 0
  ft3 fmadd.s, rne, PZERO, ONE, NZERO, PZERO, 0
  ft3 fmadd.s, rdn, PZERO, ONE, NZERO, NZERO, 0
  ft3 fmsub.s, rup, NZERO, ONE, PZERO, NZERO, 0
  ft3 fnmsub.s, rne, PZERO, ONE, PZERO, PZERO, 0
  ft3 fnmsub.s, rne, PZERO, ONE, NZERO, NZERO, 0
  /* tiny addend, tiny product */
  ft3 fmadd.s, rne, ONE, ONE, MINS, ONE, FNX
  ft3 fmadd.s, rup, ONE, ONE, MINS, 0x3f800001, FNX
  ft3 fmsub.s, rdn, ONE, ONE, MINS, 0x3f7fffff, FNX
  ft3 fmadd.s, rne, MINS, HALF, PZERO, PZERO, UFNX
  ft3 fmadd.s, rup, MINS, HALF, PZERO, MINS, UFNX
  ft3 fmadd.s, rne, MINN, HALF, MINS, 0x00400001, 0
  ft3 fmadd.s, rne, 0x3f7fffff, MINN, PZERO, MINN, UFNX

  OD_PASS
