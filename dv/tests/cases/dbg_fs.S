/* dbg_fs: floating-point state through the debug port while mstatus.FS is Off (doc/debug.rst,
   Floating-point state and mstatus.FS), with the debug sequence fs (od_test_dbg_fs). The
   program never enables the FPU before WAIT 2, where the sequence checks that fflags, frm and
   fcsr are refused with FS Off, writes f5 = DBG_VAL(5) with FS Off, sets FS to Initial, writes
   fcsr = 0x40 (frm 2, no flags), checks that FS became Dirty and writes the old mstatus back.
   After the resume the program enables FS and checks what the debugger wrote:
     1  f5 is not DBG_VAL(5)
     2  frm is not 2, 3  fflags is not 0 */
#include "od_dbg_test.h"
  .text
  .globl main
main:
  dbg_sync 1
  li a0, 100
  call dbg_work
  dbg_wait 2
  li t0, (1 << 13)
  csrs mstatus, t0
  fmv.x.w t1, f5
  li t2, DBG_VAL(5)
  bne t1, t2, fail1
  csrr t1, frm
  check_eq t1, 2, 2
  csrr t1, fflags
  check_eq t1, 0, 3
  dbg_tail
  OD_PASS
fail1:
  OD_FAIL(1)

#include "dbg_work.inc"
