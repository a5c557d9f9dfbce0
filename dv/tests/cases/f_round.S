/* f_round: dynamic rounding (rm = DYN takes frm) in every mode for the rounding instructions
   (add, multiply, divide, square root, fused multiply-add, both conversions), a static mode
   overriding frm, and the CSRs fflags, frm and fcsr: write masks, the fs* and fr* forms,
   set and clear forms, and flags accrued across instructions (ORed, never cleared by the FPU).
   Hand-worked values; the scoreboard checks every record against the model. User level: also
   compared with QEMU. Failure code = number of the check. */
#include "od_test.h"
#include "od_fp_test.h"


/* Run the dynamic-mode checks with frm = \mode, expecting the given results:
   1 + 2^-24, -1 - 2^-24, 1/3, sqrt(2), 2.5 -> int, 2^24 + 1 -> float, 1 x 1 - 1 (zero sign) */
.macro dyn_set mode, add, nadd, div, sqrt, cvtw, cvts, zero
  .set tc, tc + 1
  li t0, \mode
  fsrm t1, t0                 /* returns the previous frm */
  frrm t2
  check_eq t2, \mode, tc
  ft2 fadd.s, dyn, ONE, 0x33800000, \add, FNX
  ft2 fadd.s, dyn, NONE, 0xb3800000, \nadd, FNX
  ft2 fdiv.s, dyn, ONE, THREE, \div, FNX
  ft1 fsqrt.s, dyn, TWO, \sqrt, FNX
  ftcvtw fcvt.w.s, dyn, 0x40200000, \cvtw, FNX
  ftcvts fcvt.s.w, dyn, 16777217, \cvts, FNX
  ft3 fmadd.s, dyn, ONE, ONE, NONE, \zero, 0
  /* a static mode is not affected by frm */
  ft2 fadd.s, rne, ONE, 0x33800000, ONE, FNX
  ft2 fadd.s, rup, ONE, 0x33800000, 0x3f800001, FNX
  /* the operations without a rounding mode ignore frm (rm field = 0 encodes sub-operations) */
  ft2n fmin.s, ONE, TWO, ONE, 0
  ft2n fsgnjn.s, ONE, ONE, NONE, 0
.endm

  .text
  .globl main
main:
  OD_FP_INIT
  OD_FT_BEGIN

  /* ---- dynamic rounding in every mode, then back ----------------------------------------- */
  dyn_set 0, ONE, NONE, 0x3eaaaaab, 0x3fb504f3, 2, 0x4b800000, PZERO
  dyn_set 1, ONE, NONE, 0x3eaaaaaa, 0x3fb504f3, 2, 0x4b800000, PZERO
  dyn_set 2, ONE, 0xbf800001, 0x3eaaaaaa, 0x3fb504f3, 2, 0x4b800000, NZERO
  dyn_set 3, 0x3f800001, NONE, 0x3eaaaaab, 0x3fb504f4, 3, 0x4b800001, PZERO
  dyn_set 4, 0x3f800001, 0xbf800001, 0x3eaaaaab, 0x3fb504f3, 3, 0x4b800001, PZERO
  dyn_set 3, 0x3f800001, NONE, 0x3eaaaaab, 0x3fb504f4, 3, 0x4b800001, PZERO
  dyn_set 0, ONE, NONE, 0x3eaaaaab, 0x3fb504f3, 2, 0x4b800000, PZERO
  /* the previous value returned by fsrm */
  li t0, 2
  fsrm t1, t0
  check_eq t1, 0, 1000
  li t0, 4
  fsrm t1, t0
  check_eq t1, 2, 1001
  /* dynamic FMA family and FSUB/FMUL in RDN (overflow to -inf, zero signs) */
  fsrmi 2
  ft2 fsub.s, dyn, ONE, ONE, NZERO, 0
  ft2 fmul.s, dyn, MAXF, 0xc0000000, 0xff800000, FOF | FNX
  ft3 fmsub.s, dyn, ONE, ONE, ONE, NZERO, 0
  ft3 fnmsub.s, dyn, ONE, ONE, ONE, NZERO, 0
  ft3 fnmadd.s, dyn, ONE, ONE, NONE, NZERO, 0
  ftcvtw fcvt.wu.s, dyn, 0x3fc00000, 1, FNX
  ftcvts fcvt.s.wu, dyn, 0xffffffff, 0x4f7fffff, FNX
  fsrmi 0

  /* ---- CSR write masks ------------------------------------------------------------------- */
  li t0, 0xffffffff
  csrw fcsr, t0
  csrr t1, fcsr
  check_eq t1, 0xff, 1100
  csrr t1, frm
  check_eq t1, 7, 1101
  csrr t1, fflags
  check_eq t1, 0x1f, 1102
  csrw fflags, zero
  csrr t1, fcsr
  check_eq t1, 0xe0, 1103
  li t0, 0x3a
  csrw frm, t0                /* frm keeps 3 bits */
  csrr t1, fcsr
  check_eq t1, 0x40, 1104
  csrsi fflags, 0x14
  csrr t1, fcsr
  check_eq t1, 0x54, 1105
  csrci fflags, 0x04
  csrr t1, fflags
  check_eq t1, 0x10, 1106
  li t0, 0x3
  csrs fcsr, t0
  csrr t1, fcsr
  check_eq t1, 0x53, 1107
  li t0, 0x41
  csrc fcsr, t0
  csrr t1, fcsr
  check_eq t1, 0x12, 1108
  li t0, 0x1e5
  fscsr t1, t0                /* returns the old fcsr, keeps bits [7:0] */
  check_eq t1, 0x12, 1109
  frcsr t1
  check_eq t1, 0xe5, 1110
  li t0, 0x2b
  fsflags t1, t0
  check_eq t1, 0x05, 1111
  frflags t1
  check_eq t1, 0x0b, 1112
  frrm t1
  check_eq t1, 7, 1113
  csrwi fcsr, 0

  /* ---- flags accrue across instructions and are never cleared by the FPU ----------------- */
  fli f10, ONE
  fli f11, PZERO
  fli f12, THREE
  fli f13, NONE
  fli f14, MAXF
  fli f15, MINS
  fli f16, HALF
  fdiv.s f20, f10, f11, rne   /* DZ */
  frflags t1
  check_eq t1, FDZ, 1200
  fdiv.s f20, f10, f12, rne   /* NX */
  frflags t1
  check_eq t1, FDZ | FNX, 1201
  fsqrt.s f21, f13, rne       /* NV */
  frflags t1
  check_eq t1, FDZ | FNX | FNV, 1202
  fadd.s f22, f10, f10, rne   /* exact: nothing new */
  frflags t1
  check_eq t1, FDZ | FNX | FNV, 1203
  fmul.s f23, f14, f14, rne   /* OF, NX */
  frflags t1
  check_eq t1, FDZ | FNX | FNV | FOF, 1204
  fmul.s f24, f15, f16, rne   /* UF, NX */
  frflags t1
  check_eq t1, 0x1f, 1205
  feq.s t2, f10, f10          /* no flag: fflags unchanged */
  fmv.x.w t3, f24
  fsgnj.s f25, f10, f13
  frcsr t1
  check_eq t1, 0x1f, 1206
  /* back-to-back flag producers, each pair issued together where the pipeline allows */
  csrwi fflags, 0
  fadd.s f26, f10, f12, rne
  fmul.s f27, f14, f16, rne
  fdiv.s f28, f10, f11, rne
  fcvt.w.s t4, f14, rne
  frflags t1
  check_eq t1, FDZ | FNV, 1207
  check_eq t4, 0x7fffffff, 1208
  csrwi fflags, 0
  fcvt.s.w f29, t0, rne
  flt.s t4, f10, f12
  fmin.s f28, f10, f12
  frflags t1
  check_eq t1, 0, 1209
  check_eq t4, 1, 1210
  OD_PASS
