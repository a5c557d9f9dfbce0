/* f_illegal: reserved rounding modes and reserved F encodings raise illegal instruction (F
   specification: rm 101 and 110 are reserved; DYN with frm 101, 110 or 111 is reserved). Every
   instruction with a rounding mode is tried with rm = 5 and rm = 6, and with rm = DYN under
   frm = 5, 6 and 7; the instructions without a rounding mode stay legal under any frm. Also
   the other formats (fmt = D, H, Q), RV64-only conversions, nonzero rs2 of one-operand forms and
   FLD/FSD encodings. A trapping F instruction writes no register and accrues no flag. Expected
   behaviour from the F specification and the Floating-point unit page; the scoreboard checks
   every record. Machine mode. Failure code = number of the check. */
#include "od_test.h"
#include "od_fp_test.h"

/* the instruction must trap with illegal instruction and mtval = its bits */
.macro ill insn:vararg
  .set tc, tc + 1
  .option push
  .option norvc
88:
  \insn
  .option pop
  addi s7, s7, 1
  lw t0, 0(s6)
  bne t0, s7, 87f
  lw t0, 4(s6)
  li t1, 2
  bne t0, t1, 87f
  la t1, 88b
  lhu t2, 0(t1)
  lhu t3, 2(t1)
  slli t3, t3, 16
  or t2, t2, t3
  lw t0, 8(s6)
  bne t0, t2, 87f
  j 86f
87:
  li a0, tc
  j od_finish
86:
.endm

/* OP-FP (0x53) with funct7, rs2 and rm given; rd f5, rs1 f1 */
.macro opfp f7, rs2, rm
  .insn r 0x53, \rm, \f7, f5, f1, f\rs2
.endm
/* R4 fused forms with fmt 00 and the rm given; rd f5, rs1 f1, rs2 f2, rs3 f3 */
.macro r4 opc, rm
  .insn r4 \opc, \rm, 0, f5, f1, f2, f3
.endm

/* every rounding instruction with the rm field given must trap */
.macro all_rounding rm
  opfp_ill 0x00, 2, \rm          /* fadd.s */
  opfp_ill 0x04, 2, \rm          /* fsub.s */
  opfp_ill 0x08, 2, \rm          /* fmul.s */
  opfp_ill 0x0c, 2, \rm          /* fdiv.s */
  opfp_ill 0x2c, 0, \rm          /* fsqrt.s */
  opfp_ill 0x60, 0, \rm          /* fcvt.w.s */
  opfp_ill 0x60, 1, \rm          /* fcvt.wu.s */
  ill .insn r 0x53, \rm, 0x68, f5, x1, f0    /* fcvt.s.w */
  ill .insn r 0x53, \rm, 0x68, f5, x1, f1    /* fcvt.s.wu */
  ill r4 0x43, \rm
  ill r4 0x47, \rm
  ill r4 0x4b, \rm
  ill r4 0x4f, \rm
.endm
.macro opfp_ill f7, rs2, rm
  ill opfp \f7, \rs2, \rm
.endm

  .text
  .globl main
main:
  OD_TRAP_INIT od_skip_handler
  OD_FP_INIT
  OD_FT_BEGIN
  la s6, od_trap_rec
  li s7, 0
  fli f1, 0x3f800000
  fli f2, 0x40400000
  fli f3, 0x3f800000
  fli f5, 0x0badf00d
  li a0, 0

  /* static rm 5 and 6 */
  all_rounding 5
  all_rounding 6
  /* DYN with frm 5, 6, 7 */
  fsrmi 5
  all_rounding 7
  fsrmi 6
  all_rounding 7
  fsrmi 7
  all_rounding 7
  /* nothing was written, no flag accrued */
  check_f f5, 0x0badf00d, 500
  frflags t0
  check_eq t0, 0, 501
  check_eq a0, 0, 502
  /* frm = 7: the instructions without a rounding mode execute */
  fsgnj.s f6, f1, f2
  fsgnjn.s f6, f1, f2
  fmin.s f6, f1, f2
  fmax.s f6, f1, f2
  feq.s t0, f1, f2
  flt.s t0, f1, f2
  fle.s t0, f1, f2
  check_eq t0, 1, 503
  fclass.s t0, f1
  check_eq t0, 0x40, 504
  fmv.x.w t0, f2
  fmv.w.x f7, t0
  check_f f7, 0x40400000, 505
  check_eq s7, 65, 506
  /* back to a valid frm: DYN executes again */
  fsrmi 1
  fdiv.s f8, f1, f2
  check_f f8, 0x3eaaaaaa, 507
  check_fflags FNX, 510
  fsrmi 0

  /* reserved formats and encodings */
  ill opfp 0x01, 2, 0        /* fadd.d (fmt 01) */
  ill opfp 0x02, 2, 0        /* fadd.h (fmt 10) */
  ill opfp 0x03, 2, 0        /* fadd.q (fmt 11) */
  ill opfp 0x2c, 1, 0        /* fsqrt.s with rs2 = 1 */
  ill opfp 0x10, 2, 3        /* fsgnj funct3 011 */
  ill opfp 0x14, 2, 2        /* fmin/fmax funct3 010 */
  ill opfp 0x50, 2, 3        /* compare funct3 011 */
  ill opfp 0x60, 2, 0        /* fcvt.l.s (RV64) */
  ill opfp 0x60, 3, 0        /* fcvt.lu.s (RV64) */
  ill .insn r 0x53, 0, 0x68, f5, x1, f2      /* fcvt.s.l (RV64) */
  ill opfp 0x70, 1, 0        /* fmv.x.w with rs2 = 1 */
  ill opfp 0x70, 0, 2        /* funct5 11100 funct3 010 */
  ill opfp 0x70, 1, 1        /* fclass.s with rs2 = 1 */
  ill opfp 0x78, 0, 1        /* fmv.w.x funct3 001 */
  ill opfp 0x20, 1, 0        /* fcvt.s.d */
  ill opfp 0x7c, 0, 0        /* funct5 11111 */
  ill .insn r4 0x43, 0, 1, f5, f1, f2, f3   /* fmadd.d */
  ill .insn i 0x07, 3, f5, 0(s6)            /* fld */
  ill .insn s 0x27, 3, f5, 0(s6)            /* fsd */
  ill .insn i 0x07, 1, f5, 0(s6)            /* flh-style width 001 */
  check_f f5, 0x0badf00d, 508
  frflags t0
  check_eq t0, 0, 509
  OD_PASS

  OD_SKIP_HANDLER
