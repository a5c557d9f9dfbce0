/* dbg_regs: the register windows of the debug port while the core is halted (doc/debug.rst,
   Register map), with the debug sequence regs (od_test_dbg_regs). At WAIT 1 the sequence
   writes x18..x27 with DBG_VAL(n), f8 and f9, mepc and the address register a0 (CSR 0x810),
   reads every GPR, FPR and those CSRs back, and sets DPC to the address the program leaves in
   a6 (regs_dpc), past the spin of the WAIT and a failure branch. The program checks that every
   write took effect on resume. At WAIT 2 the sequence reads every register window again and
   the loop-buffer lines, and releases the program. */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  OD_DSP_INIT
  OD_FP_INIT
  dbg_expect 2
  la a6, regs_dpc
  dbg_wait 1
  /* only reached when DPC was not written */
  j fail_dpc
  .balign 4
regs_dpc:
  check_eq s2, DBG_VAL(18), 1
  check_eq s3, DBG_VAL(19), 2
  check_eq s4, DBG_VAL(20), 3
  check_eq s5, DBG_VAL(21), 4
  check_eq s6, DBG_VAL(22), 5
  check_eq s7, DBG_VAL(23), 6
  check_eq s8, DBG_VAL(24), 7
  check_eq s9, DBG_VAL(25), 8
  check_eq s10, DBG_VAL(26), 9
  check_eq s11, DBG_VAL(27), 10
  fmv.x.w t0, fs0
  check_eq t0, 0x3FC00000, 11
  fmv.x.w t0, fs1
  check_eq t0, 0xC0490FDB, 12
  csrr t0, mepc
  check_eq t0, 0x00001234, 13
  csrr t0, CSR_AR_A(0)
  check_eq t0, 0x00020100, 14
  /* a7 was not needed to leave the spin; the sequence set it anyway */
  check_eq a7, 1, 15
  dbg_wait 2
  dbg_tail
  OD_PASS
fail_dpc:
  OD_FAIL(20)
