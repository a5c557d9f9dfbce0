/* f_arith_cvt: FCVT.W.S, FCVT.WU.S, FCVT.S.W, FCVT.S.WU, FMV.W.X and FMV.X.W on hand-worked cases
   (F specification): every static rounding mode with ties, saturation at the range limits with NV,
   negative values that round to 0, NaN and infinite inputs, integer ties at 2^24 + 1 and 2^24 + 3,
   moves of signaling NaNs bit for bit. Every check compares the result bits and the flags the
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

  /* ---- FCVT.W.S, FCVT.WU.S --------------------------------------------------------------- */
  ftcvtw fcvt.w.s, rne, 0x3fc00000, 2, FNX
  ftcvtw fcvt.w.s, rtz, 0x3fc00000, 1, FNX
  ftcvtw fcvt.w.s, rdn, 0x3fc00000, 1, FNX
  ftcvtw fcvt.w.s, rup, 0x3fc00000, 2, FNX
  ftcvtw fcvt.w.s, rmm, 0x3fc00000, 2, FNX
  ftcvtw fcvt.w.s, rne, 0x40200000, 2, FNX
  ftcvtw fcvt.w.s, rtz, 0x40200000, 2, FNX
  ftcvtw fcvt.w.s, rdn, 0x40200000, 2, FNX
  ftcvtw fcvt.w.s, rup, 0x40200000, 3, FNX
  ftcvtw fcvt.w.s, rmm, 0x40200000, 3, FNX
  ftcvtw fcvt.w.s, rne, 0xc0200000, -2, FNX
  ftcvtw fcvt.w.s, rtz, 0xc0200000, -2, FNX
  ftcvtw fcvt.w.s, rdn, 0xc0200000, -3, FNX
  ftcvtw fcvt.w.s, rup, 0xc0200000, -2, FNX
  ftcvtw fcvt.w.s, rmm, 0xc0200000, -3, FNX
  ftcvtw fcvt.w.s, rne, 0xbf000000, 0, FNX
  ftcvtw fcvt.w.s, rdn, 0xbf000000, -1, FNX
  ftcvtw fcvt.w.s, rmm, 0xbf000000, -1, FNX
  ftcvtw fcvt.w.s, rne, 0x4f000000, 0x7fffffff, FNV
  ftcvtw fcvt.w.s, rtz, 0x4f000000, 0x7fffffff, FNV
  ftcvtw fcvt.w.s, rne, 0xcf000000, 0x80000000, 0
  ftcvtw fcvt.w.s, rne, 0xcf000001, 0x80000000, FNV
  ftcvtw fcvt.w.s, rne, 0x4effffff, 0x7fffff80, 0
  ftcvtw fcvt.w.s, rne, PINF, 0x7fffffff, FNV
  ftcvtw fcvt.w.s, rne, NINF, 0x80000000, FNV
  ftcvtw fcvt.w.s, rne, CNAN, 0x7fffffff, FNV
  ftcvtw fcvt.w.s, rne, NSNAN, 0x7fffffff, FNV
  ftcvtw fcvt.w.s, rne, 0xffc00000, 0x7fffffff, FNV
  ftcvtw fcvt.w.s, rne, NZERO, 0, 0
  ftcvtw fcvt.w.s, rne, MINS, 0, FNX
  ftcvtw fcvt.w.s, rup, MINS, 1, FNX
  ftcvtw fcvt.w.s, rdn, NMINS, -1, FNX
  ftcvtw fcvt.wu.s, rne, 0xbe99999a, 0, FNX
  ftcvtw fcvt.wu.s, rne, 0xbf333333, 0, FNV
  ftcvtw fcvt.wu.s, rtz, 0xbf333333, 0, FNX
  ftcvtw fcvt.wu.s, rne, NONE, 0, FNV
  ftcvtw fcvt.wu.s, rne, 0x4f800000, 0xffffffff, FNV
  ftcvtw fcvt.wu.s, rne, 0x4f7fffff, 0xffffff00, 0
  ftcvtw fcvt.wu.s, rtz, 0x406ccccd, 3, FNX
  ftcvtw fcvt.wu.s, rne, 0x406ccccd, 4, FNX
  ftcvtw fcvt.wu.s, rne, PINF, 0xffffffff, FNV
  ftcvtw fcvt.wu.s, rne, NINF, 0, FNV
  ftcvtw fcvt.wu.s, rne, CNAN, 0xffffffff, FNV
  ftcvtw fcvt.wu.s, rne, 0x4f000000, 0x80000000, 0
  ftcvtw fcvt.wu.s, rne, NZERO, 0, 0

  /* ---- FCVT.S.W, FCVT.S.WU --------------------------------------------------------------- */
  ftcvts fcvt.s.w, rne, 0, PZERO, 0
  ftcvts fcvt.s.w, rdn, 0, PZERO, 0
  ftcvts fcvt.s.w, rne, -1, NONE, 0
  ftcvts fcvt.s.w, rne, 0x7fffffff, 0x4f000000, FNX
  ftcvts fcvt.s.w, rtz, 0x7fffffff, 0x4effffff, FNX
  ftcvts fcvt.s.w, rdn, 0x7fffffff, 0x4effffff, FNX
  ftcvts fcvt.s.w, rup, 0x7fffffff, 0x4f000000, FNX
  ftcvts fcvt.s.w, rmm, 0x7fffffff, 0x4f000000, FNX
  ftcvts fcvt.s.w, rne, 16777217, 0x4b800000, FNX
  ftcvts fcvt.s.w, rtz, 16777217, 0x4b800000, FNX
  ftcvts fcvt.s.w, rdn, 16777217, 0x4b800000, FNX
  ftcvts fcvt.s.w, rup, 16777217, 0x4b800001, FNX
  ftcvts fcvt.s.w, rmm, 16777217, 0x4b800001, FNX
  ftcvts fcvt.s.w, rne, 16777219, 0x4b800002, FNX
  ftcvts fcvt.s.w, rtz, 16777219, 0x4b800001, FNX
  ftcvts fcvt.s.w, rmm, 16777219, 0x4b800002, FNX
  ftcvts fcvt.s.w, rne, -16777217, 0xcb800000, FNX
  ftcvts fcvt.s.w, rdn, -16777217, 0xcb800001, FNX
  ftcvts fcvt.s.w, rup, -16777217, 0xcb800000, FNX
  ftcvts fcvt.s.w, rmm, -16777217, 0xcb800001, FNX
  ftcvts fcvt.s.w, rne, 0x80000000, 0xcf000000, 0
  ftcvts fcvt.s.w, rne, 16777216, 0x4b800000, 0
  ftcvts fcvt.s.wu, rne, 0xffffffff, 0x4f800000, FNX
  ftcvts fcvt.s.wu, rtz, 0xffffffff, 0x4f7fffff, FNX
  ftcvts fcvt.s.wu, rne, 0x80000000, 0x4f000000, 0
  ftcvts fcvt.s.wu, rne, 1, ONE, 0
  ftcvts fcvt.s.wu, rne, 0, PZERO, 0

  /* ---- FMV.W.X, FMV.X.W: bit patterns unchanged (signaling NaNs too), no flags ----------- */
  li a2, SNAN
  fmv.w.x f7, a2
  fmv.x.w a3, f7
  check_eq a3, SNAN, 900
  li a2, NSNAN
  fmv.w.x f31, a2
  fsgnj.s f30, f31, f31
  fmv.x.w a3, f30
  check_eq a3, NSNAN, 901
  li a2, 0xdeadbeef
  fmv.w.x f0, a2
  fmv.x.w a4, f0
  check_eq a4, 0xdeadbeef, 902
  check_fflags 0, 903
  OD_PASS
