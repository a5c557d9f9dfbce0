/* dbg_loop_step: single step across hardware-loop ends (a corner case of the requirements;
   doc/debug.rst, Run control: a step of the last instruction of a loop body commits it,
   decrements the count once, and DPC is the loop start when the back edge was taken).
   The subroutine `nest` is a two-level loop nest: loop 1 (3 passes) around an inner loop 0 of
   three instructions that ends on a 16-bit instruction (3 passes) and a second loop 0 with a
   one-instruction body (4 passes). It first invalidates the loop buffer, so that every pass
   starts from the same buffer state. The program calls it twice:
   pass 1 runs free; the debug sequence (od_test_dbg_loop_step) halts it at breakpoints on the
   last instruction of the outer body (each of its three arrivals) and at `nest_end`, and reads
   the loop buffer there; pass 2 is stepped instruction by instruction from `nest` to
   `nest_end`, with the loop counts read after every step, and the loop buffer read at the same
   points. The sequence compares the two passes' buffer states, the program their results
   (and both with the values worked out by hand below). The padding after `nest_end` keeps
   fetch, which runs ahead while the core halts, inside this routine in both passes.
   Debug points (mailbox SYNC with the address as the point): nest, outer_last, nest_end; then
   WAIT 1 before pass 1.
   Failure codes: 1..4 pass 1 results, 5..8 pass 2 results. */
#include "od_test.h"
#include "od_dbg_test.h"

.macro addi32 rd, rs1, imm
  .insn i 0x13, 0, \rd, \rs1, \imm
.endm
.macro add32 rd, rs1, rs2
  .insn r 0x33, 0, 0, \rd, \rs1, \rs2
.endm
.macro nop32
  .insn i 0x13, 0, x0, x0, 0
.endm
/* SYNC with the address of a label (below 1 MB) as the point */
.macro dbg_sync_addr lab
  la t6, \lab
  slli t6, t6, 8
  li t5, (0xA << 28) | DBGC_SYNC
  or t6, t6, t5
  csrw mscratch, t6
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  dbg_sync_addr nest
  dbg_sync_addr outer_last
  dbg_sync_addr nest_end
  dbg_wait 1
  la a0, res_a
  call nest
  la a0, res_b
  call nest
  la s0, res_a
  lw t0, 0(s0)
  check_eq t0, 21, 1
  lw t0, 4(s0)
  check_eq t0, 99, 2
  lw t0, 8(s0)
  check_eq t0, 3, 3
  lw t0, 12(s0)
  check_eq t0, 120, 4
  la s0, res_b
  lw t0, 0(s0)
  check_eq t0, 21, 5
  lw t0, 4(s0)
  check_eq t0, 99, 6
  lw t0, 8(s0)
  check_eq t0, 3, 7
  lw t0, 12(s0)
  check_eq t0, 120, 8
  OD_PASS

  /* per outer pass: t0 += 3 (inner 1) + 4 (inner 2), t1 += t0 + 2 per inner-1 pass, t2 += 1,
     t3 = t0 + t1; final t0 = 21, t1 = 99, t2 = 3, t3 = 120 */
  .balign 8
nest:
  lbctl LB_INVAL
  li t0, 0
  li t1, 0
  li t2, 0
  lpsetupi 1, 3, outer_end
  addi32 t2, t2, 1
  lpsetupi 0, 3, in1_end
  addi32 t0, t0, 1
  add32 t1, t1, t0
  c.addi t1, 2
in1_end:
  lpsetupi 0, 4, in2_end
  addi32 t0, t0, 1
in2_end:
outer_last:
  add32 t3, t0, t1
outer_end:
  sw t0, 0(a0)
  sw t1, 4(a0)
  sw t2, 8(a0)
  sw t3, 12(a0)
nest_end:
  .rept 32
  nop32
  .endr
  ret

  .data
  .balign 16
res_a:
  .word 0, 0, 0, 0
res_b:
  .word 0, 0, 0, 0
