/* f_cancel: FDIV and FSQRT cancelled by the exception of an older instruction, then replayed.
   A misaligned or faulting load directly before the FDIV/FSQRT traps at W while the divide
   iterates in E1; the flush cancels it, the handler skips the load and the instruction is
   fetched again and restarts from its first cycle. A handler that changes the operand shows
   that the first attempt was cancelled rather than left to finish (its result would differ
   and would raise NX). Pipelined F instructions younger than the trapping load (paired with
   it or behind it) are killed: the handler sees neither their FPR write nor their flags; an F
   instruction older than the load commits before the trap. Expected values worked by hand;
   the scoreboard checks every record. Machine mode. */
#include "od_test.h"
#include "od_fp_test.h"

  .text
  .globl main
main:
  OD_TRAP_INIT od_skip_handler
  OD_FP_INIT
  la s0, od_trap_rec
  la s1, buf
  la s2, hrec
  li s3, 0x00044000
  fli f1, ONE
  fli f2, THREE
  fli f9, TWO

  /* misaligned load, then FDIV of the next bundle */
  lw a1, 1(s1)
  fdiv.s f3, f1, f2
  check_f f3, 0x3eaaaaab, 1
  check_fflags FNX, 2
  lw t0, 0(s0)
  check_eq t0, 1, 3
  lw t0, 4(s0)
  check_eq t0, 4, 4

  /* misaligned halfword load, then FSQRT, its result used at once */
  lh a1, 3(s1)
  fsqrt.s f4, f9
  fadd.s f5, f4, f4
  check_f f4, 0x3fb504f3, 5
  check_f f5, 0x403504f3, 6
  check_fflags FNX, 7

  /* load access fault (core-local region, an offset outside the register map), then FDIV
     with a dependent FMA */
  lw a1, 0(s3)
  fdiv.s f3, f9, f2, rup
  fmadd.s f6, f3, f2, f1
  check_f f3, 0x3f2aaaab, 8
  check_f f6, 0x40400000, 9
  lw t0, 4(s0)
  check_eq t0, 5, 10
  csrwi fflags, 0

  /* back-to-back FDIV and FSQRT behind a trapping load: both run, in order */
  lw a1, 3(s1)
  fdiv.s f7, f9, f9
  fsqrt.s f8, f7
  check_f f7, ONE, 11
  check_f f8, ONE, 12
  check_fflags 0, 13

  /* a trapping FSW-side instruction: misaligned store before FSQRT */
  sw a1, 2(s1)
  fsqrt.s f8, f2, rtz
  check_f f8, 0x3fddb3d7, 14
  check_fflags FNX, 15

  /* distance sweep: 0 to 5 independent ALU instructions between the trapping load and the
     FDIV / FSQRT, so the trap reaches W while the divide is in D, in its first E1 cycle, or
     several cycles into its iteration; every result must be the full one */
  .irp gap, 0, 1, 2, 3, 4, 5
  csrwi fflags, 0
  lw a1, 1(s1)
  .rept \gap
  addi a3, a3, 1
  .endr
  fdiv.s f3, f1, f2
  check_f f3, 0x3eaaaaab, 16
  lw a1, 3(s1)
  .rept \gap
  addi a3, a3, 1
  .endr
  fsqrt.s f4, f9
  check_f f4, 0x3fb504f3, 17
  check_fflags FNX, 18
  .endr
  lw t0, 0(s0)
  check_eq t0, 17, 19

  /* the handler changes the operand: the replay uses the new value (1 / 4 and sqrt(4) are
     exact, so fflags stays 0; a completed first attempt would have set NX) */
  OD_TRAP_INIT div_handler
  lw a1, 1(s1)
  fdiv.s f3, f1, f2
  check_f f3, 0x3e800000, 20
  check_fflags 0, 21
  lw t0, 0(s2)
  check_eq t0, 0, 22
  fli f2, THREE
  lw a1, 3(s1)
  fsqrt.s f3, f2
  check_f f3, TWO, 23
  check_fflags 0, 24

  /* killed pipelined F instructions: paired with the trapping load, and behind it */
  OD_TRAP_INIT rec_handler
  fli f10, 0x0badf00d
  fli f11, 0x33800000
  fli f12, 0x0badf00d
  lw a1, 1(s1)
  fadd.s f10, f1, f11            /* 1 + 2^-24: NX */
  fmadd.s f12, f1, f1, f11       /* NX */
  fmul.s f13, f2, f2
  lw t0, 0(s2)                   /* fflags at the handler */
  check_eq t0, 0, 30
  lw t0, 4(s2)                   /* f10 at the handler */
  check_eq t0, 0x0badf00d, 31
  lw t0, 8(s2)                   /* f12 at the handler */
  check_eq t0, 0x0badf00d, 32
  check_f f10, ONE, 33
  check_f f12, ONE, 34
  check_fflags FNX, 35
  /* an F instruction older than the trapping load commits before the trap */
  fli f10, 0x0badf00d
  fadd.s f10, f1, f11, rup
  lw a1, 1(s1)
  lw t0, 0(s2)
  check_eq t0, FNX, 36
  lw t0, 4(s2)
  check_eq t0, 0x3f800001, 37
  check_fflags FNX, 38
  /* an FP compare writing a GPR, killed behind the load */
  li a2, 77
  lw a1, 1(s1)
  flt.s a2, f1, f2
  check_eq a2, 1, 39
  OD_PASS

  /* skips the trapping 32-bit instruction, records fflags (cleared) and sets the divisor and
     square-root operand f2 to 4 */
  .balign 4
div_handler:
  csrw mscratch, t5
  csrrw t5, fflags, zero
  sw t5, 0(s2)
  li t5, 0x40800000
  fmv.w.x f2, t5
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  csrr t5, mscratch
  mret

  /* skips the trapping 32-bit instruction, records fflags, f10 and f12 */
  .balign 4
rec_handler:
  csrw mscratch, t5
  csrr t5, fflags
  sw t5, 0(s2)
  fmv.x.w t5, f10
  sw t5, 4(s2)
  fmv.x.w t5, f12
  sw t5, 8(s2)
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  csrr t5, mscratch
  mret

  OD_SKIP_HANDLER

  .data
  .balign 4
buf:
  .word 0x11223344, 0x55667788
hrec:
  .word 0, 0, 0
