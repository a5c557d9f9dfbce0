/* dbg_loop_halt: halts and resumes at random points while hardware loops and the MAC run
   (doc/debug.rst, Run control; doc/hwloop.rst, Interrupts, exceptions, debug). A Q15-style dot
   product of two 16-word tables (X DTCM and Y DTCM, two 16-bit lanes per word) with MACS in an
   inner hardware loop of 16 passes, inside an outer hardware loop of 100 passes that extracts
   and sums the accumulator. The debug sequence (od_test_dbg_loop_halt) halts the core at random
   cycles between SYNC 1 and SYNC 2, reads the loop registers, the accumulators and the GPRs the
   kernel uses (checked against the reference model by the debug predictor), sometimes steps,
   and resumes. The program then computes the dot product with plain RV32IM code and checks the
   kernel's sums.
   Failure codes: 1 outer count, 2 sum, 3 loop counts not 0 at the end. */
#include "od_test.h"
#include "od_dbg_test.h"

#define OUTER 100

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  li s3, 0
  li s4, 0
  la s5, xtab
  la s6, ytab
  dbg_sync 1
  lpsetupi 1, OUTER, h_out
  mv a1, s5
  mv a2, s6
  muls 0, x0, x0
  lpsetupi 0, 16, h_in
  lw t0, 0(a1)
  lw t1, 0(a2)
  c.addi a1, 4
  addi a2, a2, 4
  macs 0, t0, t1
h_in:
  extr t2, 0
  add s3, s3, t2
  addi s4, s4, 1
h_out:
  dbg_sync 2
  /* the same dot product with RV32IM: sum of lo*lo + hi*hi over the 16 words */
  li s7, 0
  mv a1, s5
  mv a2, s6
  li t3, 16
1:
  lw t0, 0(a1)
  lw t1, 0(a2)
  slli t4, t0, 16
  srai t4, t4, 16
  slli t5, t1, 16
  srai t5, t5, 16
  mul t4, t4, t5
  add s7, s7, t4
  srai t4, t0, 16
  srai t5, t1, 16
  mul t4, t4, t5
  add s7, s7, t4
  addi a1, a1, 4
  addi a2, a2, 4
  addi t3, t3, -1
  bnez t3, 1b
  li t0, OUTER
  mul s7, s7, t0
  check_eq s4, OUTER, 1
  bne s3, s7, fail2
  csrr t0, CSR_LP0COUNT
  csrr t1, CSR_LP1COUNT
  or t0, t0, t1
  check_eq t0, 0, 3
  OD_PASS
fail2:
  OD_FAIL(2)

  .data
  .balign 16
xtab:
  .word 0x00010002, 0x0003fffc, 0x7fff0005, 0x8000fff9, 0x00120034, 0xff00ff00, 0x00400040
  .word 0x1234abcd, 0x00000001, 0xfffffffe, 0x00070009, 0x01000100, 0x55aa33cc, 0x00ff00ff
  .word 0xc0003fff, 0x0badf00d

  .section .ydata, "aw", @progbits
  .balign 16
ytab:
  .word 0x7fff7fff, 0x00020003, 0xfff0000f, 0x00010001, 0x8000c000, 0x00400080, 0xffffffff
  .word 0x00300020, 0x12345678, 0x00010000, 0x0000ffff, 0x00200010, 0xabcd0123, 0x00050005
  .word 0x7f007f00, 0x00000000
