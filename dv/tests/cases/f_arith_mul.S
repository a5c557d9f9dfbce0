/* f_arith_mul: FMUL.S, FDIV.S and FSQRT.S on hand-worked IEEE 754 binary32 cases (F specification,
   IEEE 754-2019): exact and inexact results in every static rounding mode, signed zeros, invalid
   operations (0 x inf, 0/0, inf/inf, square roots of negative values), division by zero, NaN
   operands, overflow, subnormal operands and results, the 2^-150 ties and both sides of the
   tininess-after-rounding rule. Every check compares the result bits and the flags the instruction
   raised; the scoreboard compares every record with the reference model, so the expected values
   below are a second, independent source. User level: also compared with QEMU. Failure code =
   number of the check. */
#include "od_test.h"
#include "od_fp_test.h"

  .text
  .globl main
main:
  OD_FP_INIT
  OD_FT_BEGIN

  /* ---- FMUL.S ---------------------------------------------------------------------------- */
  ft2 fmul.s, rne, 0x3fc00000, TWO, THREE, 0
  ft2 fmul.s, rne, NZERO, 0x40a00000, NZERO, 0
  ft2 fmul.s, rne, NONE, NZERO, PZERO, 0
  ft2 fmul.s, rdn, PZERO, NONE, NZERO, 0
  ft2 fmul.s, rne, PZERO, PINF, CNAN, FNV
  ft2 fmul.s, rne, NINF, NZERO, CNAN, FNV
  ft2 fmul.s, rne, PINF, 0xc0000000, NINF, 0
  ft2 fmul.s, rne, QNANP, PZERO, CNAN, 0
  ft2 fmul.s, rne, SNAN, ONE, CNAN, FNV
  ft2 fmul.s, rne, MAXF, TWO, PINF, OFNX
  ft2 fmul.s, rtz, MAXF, TWO, MAXF, OFNX
  ft2 fmul.s, rdn, MAXF, TWO, MAXF, OFNX
  ft2 fmul.s, rup, MAXF, TWO, PINF, OFNX
  ft2 fmul.s, rmm, MAXF, TWO, PINF, OFNX
  ft2 fmul.s, rdn, NMAXF, TWO, NINF, OFNX
  ft2 fmul.s, rup, NMAXF, TWO, NMAXF, OFNX
  /* exact subnormal product, and 2^-150: a tie between 0 and the smallest subnormal */
  ft2 fmul.s, rne, MINN, HALF, 0x00400000, 0
  ft2 fmul.s, rne, MINS, HALF, PZERO, UFNX
  ft2 fmul.s, rtz, MINS, HALF, PZERO, UFNX
  ft2 fmul.s, rdn, MINS, HALF, PZERO, UFNX
  ft2 fmul.s, rup, MINS, HALF, MINS, UFNX
  ft2 fmul.s, rmm, MINS, HALF, MINS, UFNX
  ft2 fmul.s, rne, NMINS, HALF, NZERO, UFNX
  ft2 fmul.s, rdn, NMINS, HALF, NMINS, UFNX
  ft2 fmul.s, rup, NMINS, HALF, NZERO, UFNX
  ft2 fmul.s, rmm, NMINS, HALF, NMINS, UFNX
  /* (2^24 - 1) x 2^-150: tiny after rounding in every mode (UF), rounds to 2^-126 in RNE */
  ft2 fmul.s, rne, 0x3f7fffff, MINN, MINN, UFNX
  ft2 fmul.s, rtz, 0x3f7fffff, MINN, MAXS, UFNX
  ft2 fmul.s, rdn, 0x3f7fffff, MINN, MAXS, UFNX
  ft2 fmul.s, rup, 0x3f7fffff, MINN, MINN, UFNX
  ft2 fmul.s, rmm, 0x3f7fffff, MINN, MINN, UFNX
  /* (2^25 - 1) x 2^-151 = (31 x 2^-20) x (1082401 x 2^-131): rounds to 2^-126 at 24 bits with
     an unbounded exponent in RNE, RUP and RMM, so it is not tiny (NX only) */
  ft2 fmul.s, rne, 0x37f80000, 0x08042108, MINN, FNX
  ft2 fmul.s, rtz, 0x37f80000, 0x08042108, MAXS, UFNX
  ft2 fmul.s, rdn, 0x37f80000, 0x08042108, MAXS, UFNX
  ft2 fmul.s, rup, 0x37f80000, 0x08042108, MINN, FNX
  ft2 fmul.s, rmm, 0x37f80000, 0x08042108, MINN, FNX
  /* subnormal times normal, exact */
  ft2 fmul.s, rne, 0x00000003, 0x40000000, 0x00000006, 0
  ft2 fmul.s, rne, MAXS, 0x4b000000, 0x0bfffffe, 0

  /* ---- FDIV.S ---------------------------------------------------------------------------- */
  ft2 fdiv.s, rne, ONE, THREE, 0x3eaaaaab, FNX
  ft2 fdiv.s, rtz, ONE, THREE, 0x3eaaaaaa, FNX
  ft2 fdiv.s, rdn, ONE, THREE, 0x3eaaaaaa, FNX
  ft2 fdiv.s, rup, ONE, THREE, 0x3eaaaaab, FNX
  ft2 fdiv.s, rmm, ONE, THREE, 0x3eaaaaab, FNX
  ft2 fdiv.s, rne, NONE, THREE, 0xbeaaaaab, FNX
  ft2 fdiv.s, rtz, NONE, THREE, 0xbeaaaaaa, FNX
  ft2 fdiv.s, rdn, NONE, THREE, 0xbeaaaaab, FNX
  ft2 fdiv.s, rup, NONE, THREE, 0xbeaaaaaa, FNX
  ft2 fdiv.s, rne, 0x40c00000, THREE, TWO, 0
  ft2 fdiv.s, rne, ONE, PZERO, PINF, FDZ
  ft2 fdiv.s, rne, NONE, PZERO, NINF, FDZ
  ft2 fdiv.s, rne, ONE, NZERO, NINF, FDZ
  ft2 fdiv.s, rne, MINS, NZERO, NINF, FDZ
  ft2 fdiv.s, rne, PZERO, PZERO, CNAN, FNV
  ft2 fdiv.s, rne, PINF, NINF, CNAN, FNV
  ft2 fdiv.s, rne, PINF, TWO, PINF, 0
  ft2 fdiv.s, rne, PINF, PZERO, PINF, 0
  ft2 fdiv.s, rne, TWO, NINF, NZERO, 0
  ft2 fdiv.s, rne, NZERO, TWO, NZERO, 0
  ft2 fdiv.s, rne, QNANP, PZERO, CNAN, 0
  ft2 fdiv.s, rne, SNAN, ONE, CNAN, FNV
  ft2 fdiv.s, rne, ONE, SNAN, CNAN, FNV
  ft2 fdiv.s, rne, MAXF, HALF, PINF, OFNX
  ft2 fdiv.s, rtz, MAXF, HALF, MAXF, OFNX
  ft2 fdiv.s, rne, MINN, TWO, 0x00400000, 0
  ft2 fdiv.s, rne, MINS, TWO, PZERO, UFNX
  ft2 fdiv.s, rup, MINS, TWO, MINS, UFNX
  ft2 fdiv.s, rne, MINS, MINS, ONE, 0
  ft2 fdiv.s, rne, 0x00400000, MINN, HALF, 0
  ft2 fdiv.s, rne, MAXS, MAXS, ONE, 0
  /* 1 / max = 2^-128 (1 + 2^-24 + ...): subnormal and inexact */
  ft2 fdiv.s, rne, ONE, MAXF, 0x00200000, UFNX
  ft2 fdiv.s, rup, ONE, MAXF, 0x00200001, UFNX
  ft2 fdiv.s, rtz, ONE, MAXF, 0x00200000, UFNX

  /* ---- FSQRT.S --------------------------------------------------------------------------- */
  ft1 fsqrt.s, rne, 0x40800000, TWO, 0
  ft1 fsqrt.s, rne, 0x40100000, 0x3fc00000, 0
  ft1 fsqrt.s, rne, TWO, 0x3fb504f3, FNX
  ft1 fsqrt.s, rtz, TWO, 0x3fb504f3, FNX
  ft1 fsqrt.s, rdn, TWO, 0x3fb504f3, FNX
  ft1 fsqrt.s, rup, TWO, 0x3fb504f4, FNX
  ft1 fsqrt.s, rmm, TWO, 0x3fb504f3, FNX
  /* sqrt(1 + 2^-23) = 1 + 2^-24 - 2^-49 - ...: just below the midpoint */
  ft1 fsqrt.s, rne, 0x3f800001, ONE, FNX
  ft1 fsqrt.s, rmm, 0x3f800001, ONE, FNX
  ft1 fsqrt.s, rup, 0x3f800001, 0x3f800001, FNX
  ft1 fsqrt.s, rne, NZERO, NZERO, 0
  ft1 fsqrt.s, rne, PZERO, PZERO, 0
  ft1 fsqrt.s, rne, NONE, CNAN, FNV
  ft1 fsqrt.s, rne, NINF, CNAN, FNV
  ft1 fsqrt.s, rne, NMINS, CNAN, FNV
  ft1 fsqrt.s, rne, PINF, PINF, 0
  ft1 fsqrt.s, rne, QNANP, CNAN, 0
  ft1 fsqrt.s, rne, SNAN, CNAN, FNV
  /* subnormal operands: sqrt(2^-149) = sqrt(2) x 2^-75, sqrt(2^-127) = sqrt(2) x 2^-64 */
  ft1 fsqrt.s, rne, MINS, 0x1a3504f3, FNX
  ft1 fsqrt.s, rne, 0x00400000, 0x1fb504f3, FNX
  ft1 fsqrt.s, rne, MINN, 0x20000000, 0
  ft1 fsqrt.s, rne, MAXF, 0x5f7fffff, FNX

  OD_PASS
