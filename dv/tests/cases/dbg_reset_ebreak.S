/* dbg_reset_ebreak: EBREAKs met by a debug reset alone (doc/debug.rst, Resets, "Debug reset,
   core running"; Run control, EBREAK), with the debug sequence reset_ebreak
   (od_test_dbg_reset_ebreak). Each pass:
     WAIT 1   the sequence halts, sets CTRL.EBREAK_HALT, sets a7 (1: one more pass, 2: end)
              and resumes
     a delay loop, then SYNC 2, the sequence's reference point (it waits for it before it
              comes): the debug reset asserts a swept time after it
     twelve dependent ALU instructions, then dbg_rse_eb (EBREAK)
   Whether the EBREAK halted before the debug reset (which releases the halted core at DPC, the
   EBREAK itself, with EBREAK_HALT cleared) or the reset cleared EBREAK_HALT before it reached W,
   the EBREAK takes the breakpoint exception exactly once per pass: od_skip_handler counts it
   (cause 3, mepc at the EBREAK) and resumes after it. The program checks the count, mcause
   and mepc after every pass. */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  OD_TRAP_INIT od_skip_handler
  li s2, 0
1:
  dbg_wait 1
  li t0, 2
  beq a7, t0, 3f
  /* a delay (about 150 cycles) so that the sequence, which returns from the RESUME transfer
     and its STATUS read some 40 core cycles after the core resumed, waits for SYNC 2 before it
     comes */
  li t0, 150
5:
  addi t0, t0, -1
  bnez t0, 5b
  dbg_sync 2
  /* a chain of twelve dependent ALU instructions (one per cycle), so that the swept reset
     times start well before the EBREAK reaches W: s5 = s2 + 12 */
  addi s5, s2, 1
  .rept 11
  addi s5, s5, 1
  .endr
  .option push
  .option norvc
  .globl dbg_rse_eb
dbg_rse_eb:
  ebreak
  .option pop
  addi s2, s2, 1
  /* exactly one trap per pass, at the EBREAK */
  la t0, od_trap_rec
  lw t1, 0(t0)
  bne t1, s2, 2f
  lw t1, 4(t0)
  check_eq t1, 3, 2
  lw t1, 12(t0)
  check_eq_addr t1, dbg_rse_eb, 3
  /* the ALU chain before the EBREAK retired once: s5 = s2 + 11 after the increment */
  addi s5, s5, -11
  bne s5, s2, 4f
  j 1b
2:
  OD_FAIL(1)
4:
  OD_FAIL(4)
3:
  dbg_tail
  OD_PASS

  OD_SKIP_HANDLER
