/* f_arith_add: FADD.S and FSUB.S on hand-worked IEEE 754 binary32 cases (F specification, IEEE
   754-2019): ties and near-ties in every static rounding mode, signed zeros of exact sums,
   infinities, quiet and signaling NaNs (canonical NaN results, NV only for a signaling operand),
   overflow of max + max and at the overflow threshold in every mode and both signs, subnormal
   operands and results. Every check compares the result bits and the flags the instruction raised;
   the scoreboard compares every record with the reference model, so the expected values below are
   a second, independent source. User level: also compared with QEMU. Failure code = number of the
   check. */
#include "od_test.h"
#include "od_fp_test.h"

  .text
  .globl main
main:
  OD_FP_INIT
  OD_FT_BEGIN

  /* ---- FADD.S ---------------------------------------------------------------------------- */
  ft2 fadd.s, rne, ONE, TWO, THREE, 0
  /* 1 + 2^-24: exactly half an ulp of 1 */
  ft2 fadd.s, rne, ONE, 0x33800000, ONE, FNX
  ft2 fadd.s, rtz, ONE, 0x33800000, ONE, FNX
  ft2 fadd.s, rdn, ONE, 0x33800000, ONE, FNX
  ft2 fadd.s, rup, ONE, 0x33800000, 0x3f800001, FNX
  ft2 fadd.s, rmm, ONE, 0x33800000, 0x3f800001, FNX
  /* (1 + 2^-23) + 2^-24: a tie whose even neighbour is above */
  ft2 fadd.s, rne, 0x3f800001, 0x33800000, 0x3f800002, FNX
  ft2 fadd.s, rtz, 0x3f800001, 0x33800000, 0x3f800001, FNX
  ft2 fadd.s, rdn, 0x3f800001, 0x33800000, 0x3f800001, FNX
  ft2 fadd.s, rup, 0x3f800001, 0x33800000, 0x3f800002, FNX
  ft2 fadd.s, rmm, 0x3f800001, 0x33800000, 0x3f800002, FNX
  /* 1 + 0.75 ulp and 1 + 0.375 ulp */
  ft2 fadd.s, rne, ONE, 0x33c00000, 0x3f800001, FNX
  ft2 fadd.s, rtz, ONE, 0x33c00000, ONE, FNX
  ft2 fadd.s, rdn, ONE, 0x33c00000, ONE, FNX
  ft2 fadd.s, rup, ONE, 0x33c00000, 0x3f800001, FNX
  ft2 fadd.s, rmm, ONE, 0x33c00000, 0x3f800001, FNX
  ft2 fadd.s, rne, ONE, 0x33400000, ONE, FNX
  ft2 fadd.s, rmm, ONE, 0x33400000, ONE, FNX
  ft2 fadd.s, rup, ONE, 0x33400000, 0x3f800001, FNX
  /* negative: -1 - 2^-24 */
  ft2 fadd.s, rne, NONE, 0xb3800000, NONE, FNX
  ft2 fadd.s, rtz, NONE, 0xb3800000, NONE, FNX
  ft2 fadd.s, rdn, NONE, 0xb3800000, 0xbf800001, FNX
  ft2 fadd.s, rup, NONE, 0xb3800000, NONE, FNX
  ft2 fadd.s, rmm, NONE, 0xb3800000, 0xbf800001, FNX
  /* exact zero sums: +0 except in RDN; zeros of one sign keep it */
  ft2 fadd.s, rne, ONE, NONE, PZERO, 0
  ft2 fadd.s, rtz, ONE, NONE, PZERO, 0
  ft2 fadd.s, rup, ONE, NONE, PZERO, 0
  ft2 fadd.s, rmm, ONE, NONE, PZERO, 0
  ft2 fadd.s, rdn, ONE, NONE, NZERO, 0
  ft2 fadd.s, rne, NZERO, NZERO, NZERO, 0
  ft2 fadd.s, rup, NZERO, NZERO, NZERO, 0
  ft2 fadd.s, rne, PZERO, NZERO, PZERO, 0
  ft2 fadd.s, rdn, PZERO, NZERO, NZERO, 0
  ft2 fadd.s, rup, NZERO, PZERO, PZERO, 0
  ft2 fadd.s, rdn, PZERO, PZERO, PZERO, 0
  /* infinities */
  ft2 fadd.s, rne, PINF, NINF, CNAN, FNV
  ft2 fadd.s, rne, NINF, PINF, CNAN, FNV
  ft2 fadd.s, rne, PINF, PINF, PINF, 0
  ft2 fadd.s, rne, PINF, ONE, PINF, 0
  ft2 fadd.s, rne, NINF, MAXF, NINF, 0
  /* NaNs: canonical result, NV only for a signaling operand */
  ft2 fadd.s, rne, QNANP, ONE, CNAN, 0
  ft2 fadd.s, rne, ONE, QNANP, CNAN, 0
  ft2 fadd.s, rne, ONE, SNAN, CNAN, FNV
  ft2 fadd.s, rne, SNAN, QNANP, CNAN, FNV
  ft2 fadd.s, rne, NSNAN, PZERO, CNAN, FNV
  ft2 fadd.s, rne, QNANP, PINF, CNAN, 0
  /* overflow: max + max in every mode and both signs */
  ft2 fadd.s, rne, MAXF, MAXF, PINF, OFNX
  ft2 fadd.s, rtz, MAXF, MAXF, MAXF, OFNX
  ft2 fadd.s, rdn, MAXF, MAXF, MAXF, OFNX
  ft2 fadd.s, rup, MAXF, MAXF, PINF, OFNX
  ft2 fadd.s, rmm, MAXF, MAXF, PINF, OFNX
  ft2 fadd.s, rne, NMAXF, NMAXF, NINF, OFNX
  ft2 fadd.s, rtz, NMAXF, NMAXF, NMAXF, OFNX
  ft2 fadd.s, rdn, NMAXF, NMAXF, NINF, OFNX
  ft2 fadd.s, rup, NMAXF, NMAXF, NMAXF, OFNX
  ft2 fadd.s, rmm, NMAXF, NMAXF, NINF, OFNX
  /* the overflow threshold: max + half an ulp (2^103) and + a quarter ulp (2^102) */
  ft2 fadd.s, rne, MAXF, 0x73000000, PINF, OFNX
  ft2 fadd.s, rtz, MAXF, 0x73000000, MAXF, FNX
  ft2 fadd.s, rdn, MAXF, 0x73000000, MAXF, FNX
  ft2 fadd.s, rup, MAXF, 0x73000000, PINF, OFNX
  ft2 fadd.s, rmm, MAXF, 0x73000000, PINF, OFNX
  ft2 fadd.s, rne, MAXF, 0x72800000, MAXF, FNX
  ft2 fadd.s, rmm, MAXF, 0x72800000, MAXF, FNX
  ft2 fadd.s, rup, MAXF, 0x72800000, PINF, OFNX
  ft2 fadd.s, rdn, NMAXF, 0xf2800000, NINF, OFNX
  ft2 fadd.s, rne, NMAXF, 0xf2800000, NMAXF, FNX
  /* subnormals: exact sums, a sum that becomes normal, a subnormal lost in rounding */
  ft2 fadd.s, rne, MINS, MINS, 0x00000002, 0
  ft2 fadd.s, rne, MINN, NMINS, MAXS, 0
  ft2 fadd.s, rne, MAXS, MINS, MINN, 0
  ft2 fadd.s, rne, 0x80400000, 0x00400001, MINS, 0
  ft2 fadd.s, rne, ONE, MINS, ONE, FNX
  ft2 fadd.s, rup, ONE, MINS, 0x3f800001, FNX
  ft2 fadd.s, rdn, NONE, NMINS, 0xbf800001, FNX

  /* ---- FSUB.S ---------------------------------------------------------------------------- */
  ft2 fsub.s, rne, THREE, ONE, TWO, 0
  ft2 fsub.s, rne, ONE, ONE, PZERO, 0
  ft2 fsub.s, rdn, ONE, ONE, NZERO, 0
  ft2 fsub.s, rne, NZERO, PZERO, NZERO, 0
  ft2 fsub.s, rdn, PZERO, PZERO, NZERO, 0
  ft2 fsub.s, rne, PZERO, NZERO, PZERO, 0
  ft2 fsub.s, rne, PINF, PINF, CNAN, FNV
  ft2 fsub.s, rne, PINF, NINF, PINF, 0
  ft2 fsub.s, rne, MINN, MINS, MAXS, 0
  ft2 fsub.s, rne, NMAXF, MAXF, NINF, OFNX
  ft2 fsub.s, rtz, NMAXF, MAXF, NMAXF, OFNX
  ft2 fsub.s, rne, SNAN, SNAN, CNAN, FNV
  ft2 fsub.s, rne, ONE, 0x33800000, 0x3f7fffff, 0
  ft2 fsub.s, rne, ONE, 0x33000000, ONE, FNX
  ft2 fsub.s, rdn, ONE, 0x33000000, 0x3f7fffff, FNX

  OD_PASS
