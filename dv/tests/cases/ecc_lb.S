/* ecc_lb: loop-buffer fills from ITCM lines with ECC errors (doc/loop_buffer.rst; doc/tcm.rst,
   ECC: fetch). Three position-independent hardware-loop blocks are assembled in .text, run
   there once (error free: the reference register values), then copied word by word into an
   ITCM buffer, the word that gets the error stored last with ECCINJ armed, FENCE.I, and run
   from the buffer:
   1. a body of four lines (eight instructions) run 64 times, data bit 20 of its third
      instruction (line 2, half 0) corrected: the registers equal the reference run; at least
      248 loop-buffer hits (four lines in passes 2 to 63 at least: the buffer holds the corrected
      line); ECCCNT[0] corrected >= 1, uncorrectable 0; ECCREC: corrected, TCM 0, bank 0, half
      0, requester fetch, syndrome 0x43 (H[20]);
   2. a body of three lines run 64 times whose line 2 holds in half 1 an uncorrectable word
      that a jump in half 0 skips in every pass: no trap, the registers equal the reference
      run; the line is never allocated (a line with a fault word is not), so every pass reads it
      from the ITCM: at least 64 uncorrectable counts;
   3. a body whose second line's half 0 is uncorrectable and executed in the first pass: an
      instruction access fault with mepc = mtval = its address; the handler returns to the
      caller. */
#include "ecc_bufs.inc"

  .option norvc

/* copy the n words at a0 to a1, except word a2, then word a2 with the armed injection; uses
   t0, t1, t2 */
.macro copy_block n, w, bank, half, lo
  li t2, 0
1:
  li t0, \w
  beq t2, t0, 2f
  slli t0, t2, 2
  add t1, a0, t0
  lw t1, 0(t1)
  add t0, a1, t0
  sw t1, 0(t0)
2:
  addi t2, t2, 1
  li t0, \n
  bne t2, t0, 1b
  inj 0, \bank, \half, \lo
  lw t1, (4 * (\w))(a0)
  sw t1, (4 * (\w))(a1)
  fence
  fence.i
.endm

.macro zero_regs
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
.endm

/* s6..s11 = a0..a5 */
.macro save_regs
  mv s6, a0
  mv s7, a1
  mv s8, a2
  mv s9, a3
  mv s10, a4
  mv s11, a5
.endm

.macro cmp_regs code
  bne s6, a0, 81f
  bne s7, a1, 81f
  bne s8, a2, 81f
  bne s9, a3, 81f
  bne s10, a4, 81f
  bne s11, a5, 81f
  j 82f
81:
  OD_FAIL(\code)
82:
.endm

  .text
  .globl main
main:
  OD_LOOP_INIT
  OD_TRAP_INIT h_if
  clr_all
  /* 1: the reference run, then the corrected copy */
  zero_regs
  la t0, blk1
  jalr ra, 0(t0)
  save_regs
  la a0, blk1
  la a1, ibuf1
  copy_block 12, 4, 0, 0, (1 << 20)
  csrr s4, CSR_MHPMCOUNTER3 + 1
  zero_regs
  la t0, ibuf1
  jalr ra, 0(t0)
  csrr s5, CSR_MHPMCOUNTER3 + 1
  cmp_regs 1
  sub s5, s5, s4
  OD_RESULT s5
  sltiu t0, s5, 248
  check_eq t0, 0, 2
  preg_rd t0, OD_ECCCNT(0)
  srli t1, t0, 16
  check_eq t1, 0, 3
  beqz t0, fail4
  expect_reg OD_ECCREC, REC(0, 0, 0, 0, 0, SRC_FETCH, 0x43), 5
  /* 2: the skipped uncorrectable word */
  clr_all
  zero_regs
  la t0, blk2
  jalr ra, 0(t0)
  save_regs
  la a0, blk2
  la a1, ibuf2
  copy_block 10, 5, 0, 1, 3
  zero_regs
  la t0, ibuf2
  jalr ra, 0(t0)
  cmp_regs 6
  la t0, ntrap
  lw t1, 0(t0)
  check_eq t1, 0, 7
  preg_rd t0, OD_ECCCNT(0)
  srli t1, t0, 16
  sltiu t1, t1, 64
  check_eq t1, 0, 8
  /* 3: the executed uncorrectable word */
  la a0, blk3
  la a1, ibuf3
  copy_block 8, 4, 0, 0, (3 << 8)
  zero_regs
  la s2, ibuf3 + 16
  la t0, ibuf3
  jalr ra, 0(t0)
  la t0, ntrap
  lw t1, 0(t0)
  check_eq t1, 1, 9
  check_eq a0, 1, 10
  check_eq a1, 1, 11
  check_eq a2, 0, 12
  OD_PASS
fail4:
  OD_FAIL(4)

  /* the instruction access fault of part 3: mepc = mtval = s2; return to ra */
  .balign 4
h_if:
  csrr t0, mcause
  check_eq t0, 1, 20
  csrr t0, mtval
  bne t0, s2, fail21
  csrr t0, mepc
  bne t0, s2, fail22
  la t0, ntrap
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  csrw mepc, ra
  mret
fail21:
  OD_FAIL(21)
fail22:
  OD_FAIL(22)

  /* the blocks: word 1 the setup, the body from line 1 */
  .balign 16
blk1:
  nop
  lpsetupi 0, 64, 1f
  add a0, a0, a1
  addi a1, a1, 1
  xor a2, a2, a0
  addi a3, a3, 3
  add a4, a4, a3
  addi a5, a5, 5
  xor a2, a2, a5
  add a0, a0, a5
1:
  ret
  nop
  .balign 16
blk2:
  nop
  lpsetupi 0, 64, 1f
  addi a1, a1, 1
  add a0, a0, a1
  j 2f
  addi a0, a0, 100
2:
  xor a2, a2, a0
  addi a3, a3, 3
1:
  ret
  nop
  .balign 16
blk3:
  nop
  lpsetupi 0, 8, 1f
  addi a1, a1, 1
  add a0, a0, a1
  addi a2, a2, 7
  nop
1:
  ret
  nop

  .section .idata, "aw", @progbits
  .balign 16
ibuf1:
  .space 48
  .balign 16
ibuf2:
  .space 48
  .balign 16
ibuf3:
  .space 48

  .data
ntrap:
  .word 0
