/* f_arith_cmp: FMIN.S, FMAX.S, the sign injections, FEQ.S, FLT.S, FLE.S and FCLASS.S on
   hand-worked IEEE 754 binary32 cases (F specification with the IEEE 754-2019 minimumNumber and
   maximumNumber): -0 < +0, one or two NaN operands, NV for signaling operands (FEQ quiet, FLT and
   FLE signaling), NaN payloads kept by the sign injections, every class of FCLASS. Every check
   compares the result bits and the flags the instruction raised; the scoreboard compares every
   record with the reference model, so the expected values below are a second, independent source.
   User level: also compared with QEMU. Failure code = number of the check. */
#include "od_test.h"
#include "od_fp_test.h"

  .text
  .globl main
main:
  OD_FP_INIT
  OD_FT_BEGIN

  /* ---- FMIN.S, FMAX.S -------------------------------------------------------------------- */
  ft2n fmin.s, ONE, TWO, ONE, 0
  ft2n fmax.s, ONE, TWO, TWO, 0
  ft2n fmin.s, NZERO, PZERO, NZERO, 0
  ft2n fmin.s, PZERO, NZERO, NZERO, 0
  ft2n fmax.s, NZERO, PZERO, PZERO, 0
  ft2n fmax.s, PZERO, NZERO, PZERO, 0
  ft2n fmin.s, QNANP, ONE, ONE, 0
  ft2n fmax.s, ONE, QNANP, ONE, 0
  ft2n fmin.s, SNAN, ONE, ONE, FNV
  ft2n fmax.s, ONE, SNAN, ONE, FNV
  ft2n fmin.s, QNANP, QNANP, CNAN, 0
  ft2n fmax.s, SNAN, QNANP, CNAN, FNV
  ft2n fmin.s, NINF, PINF, NINF, 0
  ft2n fmax.s, NMAXF, NINF, NMAXF, 0
  ft2n fmin.s, MINS, NMINS, NMINS, 0
  ft2n fmax.s, NSNAN, NINF, NINF, FNV

  /* ---- FSGNJ.S, FSGNJN.S, FSGNJX.S (bits moved, NaNs unchanged, no flags) ----------------- */
  ft2n fsgnj.s, ONE, NZERO, NONE, 0
  ft2n fsgnj.s, NONE, PZERO, ONE, 0
  ft2n fsgnjn.s, ONE, PZERO, NONE, 0
  ft2n fsgnjn.s, NONE, NONE, ONE, 0
  ft2n fsgnjx.s, NONE, NONE, ONE, 0
  ft2n fsgnjx.s, NONE, ONE, NONE, 0
  ft2n fsgnj.s, SNAN, NZERO, NSNAN, 0
  ft2n fsgnjx.s, QNANP, NONE, 0xffc12345, 0
  ft2n fsgnjn.s, NSNAN, NZERO, SNAN, 0
  ft2n fsgnj.s, PINF, SNAN, PINF, 0

  /* ---- FEQ.S, FLT.S, FLE.S --------------------------------------------------------------- */
  ftcmp feq.s, ONE, ONE, 1, 0
  ftcmp feq.s, PZERO, NZERO, 1, 0
  ftcmp feq.s, ONE, TWO, 0, 0
  ftcmp feq.s, QNANP, ONE, 0, 0
  ftcmp feq.s, CNAN, CNAN, 0, 0
  ftcmp feq.s, SNAN, ONE, 0, FNV
  ftcmp feq.s, ONE, NSNAN, 0, FNV
  ftcmp flt.s, ONE, TWO, 1, 0
  ftcmp flt.s, TWO, ONE, 0, 0
  ftcmp flt.s, ONE, ONE, 0, 0
  ftcmp flt.s, NZERO, PZERO, 0, 0
  ftcmp flt.s, NINF, PINF, 1, 0
  ftcmp flt.s, NMINS, MINS, 1, 0
  ftcmp flt.s, NONE, NMINS, 1, 0
  ftcmp flt.s, QNANP, ONE, 0, FNV
  ftcmp flt.s, ONE, SNAN, 0, FNV
  ftcmp fle.s, ONE, ONE, 1, 0
  ftcmp fle.s, NZERO, PZERO, 1, 0
  ftcmp fle.s, PZERO, NZERO, 1, 0
  ftcmp fle.s, TWO, ONE, 0, 0
  ftcmp fle.s, MINS, MAXS, 1, 0
  ftcmp fle.s, CNAN, CNAN, 0, FNV
  ftcmp fle.s, PINF, PINF, 1, 0

  /* ---- FCLASS.S -------------------------------------------------------------------------- */
  ftcls NINF, 0x001
  ftcls NONE, 0x002
  ftcls NMAXF, 0x002
  ftcls NMINS, 0x004
  ftcls 0x807fffff, 0x004
  ftcls NZERO, 0x008
  ftcls PZERO, 0x010
  ftcls MINS, 0x020
  ftcls MAXS, 0x020
  ftcls ONE, 0x040
  ftcls MINN, 0x040
  ftcls PINF, 0x080
  ftcls SNAN, 0x100
  ftcls NSNAN, 0x100
  ftcls 0x7fbfffff, 0x100
  ftcls CNAN, 0x200
  ftcls 0xffc00000, 0x200
  ftcls QNANP, 0x200

  OD_PASS
