/* f_hazards: FP dependencies through the pipeline. FMA-class results consumed at distance 1 to
   5 (define-use interlock, FW forwarding, register file), FLW results consumed at once
   (load-use) by arithmetic, FSW data, FMV.X.W and compares, dependent fused multiply-add chains
   back to back, FP results to GPR consumers (compares, FMV.X.W, FCVT.W.S into ALU, branch,
   load address and store data), GPR results into FMV.W.X and FCVT.S.W, two writers of one FPR
   in flight (FLW after an FP instruction, and the reverse), F instructions paired with slot-0
   instructions in both orders, and fflags read right after the instructions that raise them.
   Expected values worked by hand; the scoreboard checks every record. User level: also
   compared with QEMU. */
#include "od_test.h"
#include "od_fp_test.h"

  .text
  .globl main
main:
  OD_FP_INIT
  la s0, xbuf
  la s1, ybuf
  fli f1, ONE
  fli f2, TWO
  fli f3, THREE

  /* define-use at distance 1..5 */
  fadd.s f4, f1, f2              /* 3 */
  fadd.s f5, f4, f1              /* 4, distance 1 */
  fmul.s f6, f4, f2              /* 6, distance 2 */
  fsub.s f7, f5, f1              /* 3 */
  nop
  fadd.s f8, f4, f7              /* 6, distance 4 from f4's writer... */
  nop
  nop
  nop
  fadd.s f9, f8, f6              /* 12 after three fillers */
  check_f f5, 0x40800000, 1
  check_f f6, 0x40c00000, 2
  check_f f8, 0x40c00000, 3
  check_f f9, 0x41400000, 4

  /* a dependent FMA chain back to back: f10 = ((((1*2+1)*2+1)*2+1)*2+1) = 31 */
  fmv.s f10, f1
  fmadd.s f10, f10, f2, f1
  fmadd.s f10, f10, f2, f1
  fmadd.s f10, f10, f2, f1
  fmadd.s f10, f10, f2, f1
  check_f f10, 0x41f80000, 5
  /* the chain through the addend and through both multiplicands */
  fmadd.s f11, f2, f2, f1        /* 5 */
  fmadd.s f11, f1, f1, f11       /* 6 */
  fmsub.s f11, f11, f11, f11     /* 30 */
  fnmadd.s f11, f11, f1, f11     /* -60 */
  fnmsub.s f11, f11, f1, f3      /* 63 */
  check_f f11, 0x427c0000, 6
  /* four interleaved chains (each FMA depends on the one four before it) */
  fmv.s f12, f1
  fmv.s f13, f2
  fmv.s f14, f3
  fmv.s f15, f1
  .rept 4
  fmadd.s f12, f12, f2, f1
  fmadd.s f13, f13, f2, f1
  fmadd.s f14, f14, f2, f1
  fmadd.s f15, f15, f2, f1
  .endr
  check_f f12, 0x41f80000, 7     /* 31 */
  check_f f13, 0x423c0000, 8     /* 47 */
  check_f f14, 0x427c0000, 9     /* 63 */
  check_f f15, 0x41f80000, 10

  /* load-use: FLW results consumed by the next instruction */
  flw f16, 0(s0)                 /* 1.5 */
  fadd.s f17, f16, f16           /* 3 */
  flw f18, 4(s0)                 /* 2.5 */
  fsw f18, 16(s0)
  flw f19, 0(s1)                 /* -4 */
  fmv.x.w a0, f19
  flw f20, 4(s1)                 /* 0.25 */
  flt.s a1, f20, f16
  flw f21, 0(s0)
  fmadd.s f22, f21, f21, f21     /* 1.5*1.5+1.5 = 3.75 */
  flw f23, 4(s0)
  fcvt.w.s a2, f23, rne          /* 2 */
  check_f f17, 0x40400000, 11
  lw t0, 16(s0)
  check_eq t0, 0x40200000, 12
  check_eq a0, 0xc0800000, 13
  check_eq a1, 1, 14
  check_f f22, 0x40700000, 15
  check_eq a2, 2, 16

  /* FP results to GPR consumers at once */
  feq.s a3, f1, f1
  add a3, a3, a3                 /* 2 */
  fcvt.w.s a4, f3
  slli a4, a4, 2                 /* 12 */
  fmv.x.w a5, f2
  srli a5, a5, 23                /* 0x80 */
  fclass.s a6, f1
  addi a6, a6, 1                 /* 0x41 */
  check_eq a3, 2, 17
  check_eq a4, 12, 18
  check_eq a5, 0x80, 19
  check_eq a6, 0x41, 20
  fcvt.w.s t1, f2                /* 2: a load address index */
  slli t1, t1, 2
  add t1, t1, s0
  lw a7, 0(t1)                   /* xbuf[2] */
  check_eq a7, 0x12345678, 21
  flt.s t2, f1, f2
  bnez t2, 1f
  OD_FAIL(22)
1:
  fmv.x.w t3, f3
  sw t3, 20(s0)
  lw t4, 20(s0)
  check_eq t4, THREE, 23

  /* GPR results into FMV.W.X and FCVT.S.W at once */
  li t0, 5
  addi t0, t0, 2
  fcvt.s.w f24, t0               /* 7 */
  lui t1, 0x40a00
  fmv.w.x f25, t1                /* 5 */
  lw t2, 8(s0)
  fmv.w.x f26, t2                /* 0x12345678 */
  mul t3, t0, t0
  fcvt.s.wu f27, t3              /* 49 */
  check_f f24, 0x40e00000, 24
  check_f f25, 0x40a00000, 25
  check_f f26, 0x12345678, 26
  check_f f27, 0x42440000, 27

  /* two writers of one FPR in flight: the younger wins */
  fadd.s f28, f1, f1             /* 2 */
  flw f28, 0(s0)                 /* 1.5 */
  fadd.s f29, f28, f1            /* 2.5 */
  check_f f29, 0x40200000, 28
  flw f28, 4(s0)                 /* 2.5 */
  fadd.s f28, f1, f1             /* 2 */
  fadd.s f29, f28, f1            /* 3 */
  check_f f29, 0x40400000, 29
  fmadd.s f28, f2, f2, f2        /* 6 */
  fmv.w.x f28, zero              /* 0 */
  fadd.s f29, f28, f3            /* 3 */
  check_f f29, 0x40400000, 30

  /* pairs of F and slot-0 instructions in both orders, independent and mixed */
  fadd.s f4, f1, f2
  addi a0, zero, 11
  addi a1, zero, 12
  fmul.s f5, f2, f3
  flw f6, 0(s0)
  fsub.s f7, f3, f1
  fmadd.s f8, f2, f2, f1
  flw f9, 4(s0)
  fsw f3, 24(s0)
  fdiv.s f10, f3, f2
  fsqrt.s f11, f2
  sw a1, 28(s0)
  beq a0, a1, 2f
  fmin.s f12, f1, f2
  fmax.s f13, f1, f2
  bne a0, a1, 3f
2:
  OD_FAIL(31)
3:
  check_f f4, 0x40400000, 32
  check_f f5, 0x40c00000, 33
  check_f f6, 0x3fc00000, 34
  check_f f7, 0x40000000, 35
  check_f f8, 0x40a00000, 36
  check_f f9, 0x40200000, 37
  check_f f10, 0x3fc00000, 38
  check_f f11, 0x3fb504f3, 39
  check_f f12, ONE, 40
  check_f f13, TWO, 41
  lw t0, 24(s0)
  check_eq t0, THREE, 42
  lw t0, 28(s0)
  check_eq t0, 12, 43

  /* flags of FPR-destination instructions (accrued a cycle after W) next to flags of
     GPR-destination instructions (accrued at W), in both orders: each record shows the flags
     accrued in program order up to itself (the scoreboard compares fflags_wdata) */
  fli f20, SNAN
  fli f21, 0x33800000
  csrwi fflags, 0
  fadd.s f22, f1, f21, rup       /* NX */
  feq.s t0, f20, f1              /* NV */
  fcvt.w.s t1, f20               /* NV */
  fmul.s f23, f1, f21            /* exact */
  fsqrt.s f24, f13               /* NX: sqrt(2) */
  flt.s t2, f1, f2
  frflags t3
  check_eq t3, FNX | FNV, 47
  csrwi fflags, 0
  feq.s t0, f20, f1              /* NV */
  fadd.s f22, f1, f21, rup       /* NX */
  frflags t3
  check_eq t3, FNX | FNV, 48
  csrwi fflags, 0
  fcvt.w.s t1, f21, rup          /* NX: 2^-24 rounds up to 1 */
  fdiv.s f25, f1, f11            /* 1 / sqrt(2): NX */
  fmadd.s f26, f20, f1, f1       /* NV */
  frflags t3
  check_eq t3, FNX | FNV, 49
  check_eq t1, 1, 50

  /* fflags read right after the producers */
  csrwi fflags, 0
  fdiv.s f14, f1, f3
  frflags t0
  check_eq t0, FNX, 44
  fsqrt.s f15, f19
  frflags t0
  check_eq t0, FNX | FNV, 45
  csrwi fflags, 0
  fadd.s f16, f1, f1
  fmul.s f17, f1, f1
  frflags t0
  check_eq t0, 0, 46
  OD_PASS

  .data
  .balign 8
xbuf:
  .word 0x3fc00000, 0x40200000, 0x12345678, 0
  .space 32

  .section .ydata, "aw", @progbits
  .balign 8
ybuf:
  .word 0xc0800000, 0x3e800000
