/* perf_mispredict_align: the mispredict penalty at every target alignment (doc/fetch.rst, E1
   mispredict and Line pairs; doc/align.rst; doc/loop_buffer.rst). The specification's figure:
   exactly three bubbles between the branch in E1 and its target in E1, whatever the halfword
   offset of the target in its fetch line and whatever the length of the target instruction,
   for the targets of forward and backward branches and of JALR, fetched from the ITCM or from
   the loop buffer, in both configurations (a redirect to the last halfword of a line reads the
   line and its successor in one cycle).
   Static prediction (odcfg[0] = 1) throughout, so every prediction is a function of the code
   and of the BTB contents, which the program controls:
   * F, forward branches: beq x0, x0 to a target in the next line. Forward conditional branches
     are predicted not taken even on a BTB hit, so each one is mispredicted.
   * B, backward branches: the same units laid out in descending address order, each beq
     jumping back to the next unit. The BTB is overwritten before the measured pass (routine
     btb_flush: 64 lines, each with a JAL to its own fall-through, writing every BTB index of
     either configuration with its own tag), so no backward branch hits and each one is
     mispredicted (predicted not taken, taken).
   * J, JALR: jalr x0 to the next unit's target through t3, t4, t5, a7, loaded before the
     window; after btb_flush the JALR misses, is not predicted and is mispredicted.
   * L, the loop buffer: hardware loop 0 around a body [chain increment, forward beq to a
     target in the next line, the target unit's three fills, the last of which ends the body].
     The body (at most four lines) fits in the loop buffer of both configurations, so from the
     second pass on every target line, and its successor, come from the buffer; the program
     checks that the 16 extra passes read fewer than 16 ITCM lines (mhpmcounter3).
   Targets: halfword offset k = 0, 1, 2, 3 of the line (byte offsets 0, 2, 4, 6), and target
   instructions of 32 bits (c = 32: addi; at k = 3 it straddles two lines) or 16 bits (c = 16:
   c.addi). Every unit is [T: fill, fill, fill, branch]: the three fills have the target's length
   and form a dependency chain (each reads the a1 the previous one wrote), so each issues alone
   and the timing after the target does not depend on how the target line pairs instructions
   (the specification lists the one-instruction bundle after a target at halfword 3 as a
   pairing rule, not as mispredict cost); the branch is independent and pairs with the third
   fill. Each figure compares a block with the straight-line reference of the same instructions
   in the same bundles (the branches not taken, bne x0, x0, or a JALR to its own fall-through,
   which is no mispredict; no padding): for F, B and J, NCOPY = 4 mispredicts per block,
   figure = 100 * (cycles(block) - cycles(reference)) / 4; for L, 16 more passes of the loop,
   figure = 100 * ((M(18) - M(2)) - (R(18) - R(2))) / 16.
   Results (hundredths of a cycle per mispredict), in this order, every one = 300:
     #0..#3   F, 32-bit target at k = 0..3      #4..#7   F, 16-bit target at k = 0..3
     #8..#11  B, 32-bit                         #12..#15 B, 16-bit
     #16..#19 J, 32-bit                         #20..#23 J, 16-bit
     #24..#27 L, 32-bit                         #28..#31 L, 16-bit
   The program also checks the loop results (the fills count the passes) and the ITCM reads of
   the loop-buffer runs; the scoreboard checks every retired instruction against the model. */
#include "od_test.h"

/* the line layout below is exact: 32-bit encodings unless a macro asks for a 16-bit one, and
   no linker relaxation */
  .option norvc
  .option norelax

#define NCOPY 4
#define LOOP_N1 2
#define LOOP_N2 18

/* one filler of c bits on register r (a1: every fill of a unit reads the previous one) */
.macro fill c, r
  .if \c == 16
  .option push
  .option rvc
  c.addi \r, 1
  .option pop
  .else
  addi \r, \r, 1
  .endif
.endm

/* the three fillers of a unit, the first of which is the target: a dependency chain on a1 */
.macro fill3 c
  fill \c, a1
  fill \c, a1
  fill \c, a1
.endm

/* never-executed padding up to the next line, then k halfwords (c.nop), so that the next
   instruction is at halfword k of a line that no earlier instruction of the block occupies. For
   k = 0 at least one halfword comes first: a branch to its own fall-through is no mispredict */
.macro pad k
  .if \k == 0
  .2byte 0x0001
  .endif
  .balign 8
  .rept \k
  .2byte 0x0001
  .endr
.endm

/* a run of independent ALU pairs closing every block, so that the last redirect is paid inside
   the measured window */
.macro tail
  .rept 4
  addi a3, a3, 1
  addi a4, a4, 1
  .endr
.endm

/* window start: the first branch is the younger instruction of a bundle, as in every unit */
.macro win_begin
  csrr t0, mcycle
  addi a3, a3, 1
.endm

.macro win_end
  tail
  csrr t1, mcycle
  sub a0, t1, t0
  ret
.endm

/* ---- F: forward branches, target at halfword k, target instructions of c bits ---- */
.macro blk_f name, c, k
  .balign 8
\name:
  win_begin
  beq zero, zero, \name\()_t1
  pad \k
\name\()_t1:
  fill3 \c
  beq zero, zero, \name\()_t2
  pad \k
\name\()_t2:
  fill3 \c
  beq zero, zero, \name\()_t3
  pad \k
\name\()_t3:
  fill3 \c
  beq zero, zero, \name\()_t4
  pad \k
\name\()_t4:
  fill3 \c
  win_end
.endm

/* ---- B: backward branches: unit 4 at the lowest address, the entry at the highest ---- */
.macro blk_b name, c, k
  pad \k
\name\()_t4:
  fill3 \c
  win_end
  pad \k
\name\()_t3:
  fill3 \c
  beq zero, zero, \name\()_t4
  pad \k
\name\()_t2:
  fill3 \c
  beq zero, zero, \name\()_t3
  pad \k
\name\()_t1:
  fill3 \c
  beq zero, zero, \name\()_t2
  .balign 8
\name:
  win_begin
  beq zero, zero, \name\()_t1
.endm

/* ---- J: JALR to the next unit's target, the addresses in t3, t4, t5, a7 ---- */
.macro blk_j name, c, k
  .balign 8
\name:
  la t3, \name\()_t1
  la t4, \name\()_t2
  la t5, \name\()_t3
  la a7, \name\()_t4
  win_begin
  jalr zero, 0(t3)
  pad \k
\name\()_t1:
  fill3 \c
  jalr zero, 0(t4)
  pad \k
\name\()_t2:
  fill3 \c
  jalr zero, 0(t5)
  pad \k
\name\()_t3:
  fill3 \c
  jalr zero, 0(a7)
  pad \k
\name\()_t4:
  fill3 \c
  win_end
.endm

/* ---- references: the same instructions in the same bundles, straight-line ---- */
.macro ref_br name, c
  .balign 8
\name:
  win_begin
  .rept NCOPY
  bne zero, zero, .
  fill3 \c
  .endr
  win_end
.endm

.macro ref_j name, c
  .balign 8
\name:
  la t3, \name\()_t1
  la t4, \name\()_t2
  la t5, \name\()_t3
  la a7, \name\()_t4
  win_begin
  jalr zero, 0(t3)
\name\()_t1:
  fill3 \c
  jalr zero, 0(t4)
\name\()_t2:
  fill3 \c
  jalr zero, 0(t5)
\name\()_t3:
  fill3 \c
  jalr zero, 0(a7)
\name\()_t4:
  fill3 \c
  win_end
.endm

/* ---- L: hardware loop 0, a5 passes, a body held by the loop buffer; a0 = cycles, a6 = ITCM
   line reads of the call, a1 = 4 x passes. The body starts with a chain increment (it reads the
   last fill of the previous pass, so it never pairs across the back edge, whatever the line of
   that fill) and the branch, which pairs with it ---- */
.macro blk_l name, c, k
  .balign 8
\name:
  li a1, 0
  csrr a6, CSR_MHPMCOUNTER3
  csrr t0, mcycle
  lpsetup 0, a5, \name\()_end
  addi a1, a1, 1
  beq zero, zero, \name\()_t1
  pad \k
\name\()_t1:
  fill3 \c
\name\()_end:
  csrr t1, mcycle
  csrr t2, CSR_MHPMCOUNTER3
  sub a0, t1, t0
  sub a6, t2, a6
  ret
.endm

.macro ref_l name, c
  .balign 8
\name:
  li a1, 0
  csrr a6, CSR_MHPMCOUNTER3
  csrr t0, mcycle
  lpsetup 0, a5, \name\()_end
  addi a1, a1, 1
  bne zero, zero, .
  fill3 \c
\name\()_end:
  csrr t1, mcycle
  csrr t2, CSR_MHPMCOUNTER3
  sub a0, t1, t0
  sub a6, t2, a6
  ret
.endm

/* figure of block blk against the reference cycles in register ref (mis_run) */
.macro figure blk, ref
  la s4, \blk
  mv s5, \ref
  jal ra, mis_run
.endm

/* reference cycles of block blk into register out (mis_ref) */
.macro measure_ref blk, out
  la s4, \blk
  jal ra, mis_ref
  mv \out, a0
.endm

/* loop-buffer figure of block blk against the reference increments in ref (cycles) and the
   pass count check (code 40 + id). The 16 extra passes must read fewer than 16 ITCM lines
   (code 20 + id): a body line that is not held in the buffer would be read in every pass. (The
   calls' code around the loop may hit or miss depending on what the caller left in the
   buffer, so the difference is not exactly zero.) */
.macro figure_l blk, ref, id
  li a5, LOOP_N1
  jal ra, \blk
  check_eq a1, 4 * LOOP_N1, 40 + \id
  mv s2, a0
  mv s3, a6
  li a5, LOOP_N2
  jal ra, \blk
  check_eq a1, 4 * LOOP_N2, 40 + \id
  sub a0, a0, s2
  sub a6, a6, s3
  li t2, LOOP_N2 - LOOP_N1
  bge a6, t2, 1f
  sub a0, a0, \ref
  li t2, 100
  mul a0, a0, t2
  li t2, LOOP_N2 - LOOP_N1
  div a0, a0, t2
  OD_RESULT a0
  j 2f
1:
  OD_FAIL(20 + \id)
2:
.endm

/* reference of the loop-buffer blocks: cycles of LOOP_N2 - LOOP_N1 passes into \out */
.macro ref_loop blk, out
  li a5, LOOP_N1
  jal ra, \blk
  check_eq a1, 4 * LOOP_N1, 38
  mv s2, a0
  mv s3, a6
  li a5, LOOP_N2
  jal ra, \blk
  check_eq a1, 4 * LOOP_N2, 39
  sub \out, a0, s2
  sub a6, a6, s3
  li t2, LOOP_N2 - LOOP_N1
  blt a6, t2, 1f
  OD_FAIL(37)
1:
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  csrwi CSR_ODCFG, 1
  /* references: s8 = branch blocks, s9 = JALR blocks (32-bit targets), s10, s11 (16-bit) */
  measure_ref r_br32, s8
  measure_ref r_j32, s9
  measure_ref r_br16, s10
  measure_ref r_j16, s11
  /* #0..#7: forward */
  .irp blk, f32_0, f32_1, f32_2, f32_3
  figure \blk, s8
  .endr
  .irp blk, f16_0, f16_1, f16_2, f16_3
  figure \blk, s10
  .endr
  /* #8..#15: backward */
  .irp blk, b32_0, b32_1, b32_2, b32_3
  figure \blk, s8
  .endr
  .irp blk, b16_0, b16_1, b16_2, b16_3
  figure \blk, s10
  .endr
  /* #16..#23: JALR */
  .irp blk, j32_0, j32_1, j32_2, j32_3
  figure \blk, s9
  .endr
  .irp blk, j16_0, j16_1, j16_2, j16_3
  figure \blk, s11
  .endr
  /* #24..#31: loop buffer (one warm-up call of each block first) */
  li a5, LOOP_N1
  jal ra, rl32
  ref_loop rl32, s8
  li a5, LOOP_N1
  jal ra, rl16
  ref_loop rl16, s10
  .irp id, 0, 1, 2, 3
  li a5, LOOP_N1
  jal ra, l32_\id
  figure_l l32_\id, s8, \id
  .endr
  .irp id, 0, 1, 2, 3
  li a5, LOOP_N1
  jal ra, l16_\id
  figure_l l16_\id, s10, 4 + \id
  .endr
  csrwi CSR_ODCFG, 0
  OD_PASS

/* mis_ref: a0 = cycles of the block at s4, the second of two passes, each after btb_flush
   (the first pass warms the return stack and the loop buffer) */
  .balign 8
mis_ref:
  mv s6, ra
  li s0, 2
1:
  jal ra, btb_flush
  jalr ra, s4
  addi s0, s0, -1
  bnez s0, 1b
  mv ra, s6
  ret

/* mis_run: result = 100 * (cycles(block at s4) - s5) / NCOPY */
mis_run:
  mv s7, ra
  jal ra, mis_ref
  sub a0, a0, s5
  li t2, 100
  mul a0, a0, t2
  li t2, NCOPY
  div a0, a0, t2
  OD_RESULT a0
  mv ra, s7
  ret

/* btb_flush: 64 consecutive lines, each [nop | jal x0 to the next line]: every BTB index of
   either configuration gets an entry of this routine (a jump to its own fall-through is no
   mispredict, so the routine costs about one cycle a line) */
  .balign 8
btb_flush:
  .rept 63
  nop
  jal zero, 1f
1:
  .endr
  nop
  ret

  ref_br r_br32, 32
  ref_br r_br16, 16
  ref_j r_j32, 32
  ref_j r_j16, 16
  blk_f f32_0, 32, 0
  blk_f f32_1, 32, 1
  blk_f f32_2, 32, 2
  blk_f f32_3, 32, 3
  blk_f f16_0, 16, 0
  blk_f f16_1, 16, 1
  blk_f f16_2, 16, 2
  blk_f f16_3, 16, 3
  blk_b b32_0, 32, 0
  blk_b b32_1, 32, 1
  blk_b b32_2, 32, 2
  blk_b b32_3, 32, 3
  blk_b b16_0, 16, 0
  blk_b b16_1, 16, 1
  blk_b b16_2, 16, 2
  blk_b b16_3, 16, 3
  blk_j j32_0, 32, 0
  blk_j j32_1, 32, 1
  blk_j j32_2, 32, 2
  blk_j j32_3, 32, 3
  blk_j j16_0, 16, 0
  blk_j j16_1, 16, 1
  blk_j j16_2, 16, 2
  blk_j j16_3, 16, 3
  ref_l rl32, 32
  ref_l rl16, 16
  blk_l l32_0, 32, 0
  blk_l l32_1, 32, 1
  blk_l l32_2, 32, 2
  blk_l l32_3, 32, 3
  blk_l l16_0, 16, 0
  blk_l l16_1, 16, 1
  blk_l l16_2, 16, 2
  blk_l l16_3, 16, 3
