/* loop_basic: hardware loops (doc/isa.rst loop setup and loop semantics, doc/hwloop.rst).
   LPSETUPI and LPSETUP, bodies of one to many instructions with 16- and 32-bit instructions,
   nested loops with separate and with shared ends, count 0 (the body is skipped), count 1,
   a loop end on a 32-bit instruction that straddles a fetch line, setup through the loop CSRs
   and their read-back, a branch out of a body, a predicated-off last instruction, and
   exceptions in a body (the handler skips the trapping instruction): in the middle of the
   body (every pass still loops) and as the last instruction (it does not commit, so no back
   edge is taken and the count stays), a call from a body, and an end in the middle of a
   32-bit instruction (never reached; fetch's undo of a back edge at an inconsistent end).
   Every committed instruction is compared with the reference model by the scoreboard; the
   program checks the final values itself as well.
   Failure codes: the number of the failing check. */
#include "od_test.h"

/* 32-bit forms that the assembler never compresses, for exact body layouts */
.macro addi32 rd, rs1, imm
  .insn i 0x13, 0, \rd, \rs1, \imm
.endm
.macro nop32
  .insn i 0x13, 0, x0, x0, 0
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  OD_TRAP_INIT od_skip_handler

  /* 1: one-instruction body, LPSETUPI, 32-bit */
  li a0, 0
  lpsetupi 0, 5, 1f
  addi32 a0, a0, 3
1:
  check_eq a0, 15, 1

  /* 2: one-instruction body, 16-bit */
  li a0, 0
  lpsetupi 1, 7, 1f
  c.addi a0, 2
1:
  check_eq a0, 14, 2

  /* 3: LPSETUP with the count in a register, mixed 16/32-bit body of five instructions */
  li a0, 0
  li a1, 0
  li t0, 9
  lpsetup 0, t0, 1f
  c.addi a0, 1
  addi a1, a1, 2
  c.add a1, a0
  xori a2, a1, 0x55
  c.mv a3, a2
1:
  check_eq a0, 9, 3
  check_eq a1, 63, 4
  check_eq a3, 106, 5

  /* 4: nested loops, separate ends: outer loop 1 (4 passes), inner loop 0 (3 passes) */
  li a0, 0
  li a1, 0
  lpsetupi 1, 4, 2f
  addi a1, a1, 1
  lpsetupi 0, 3, 1f
  addi a0, a0, 1
  c.addi a0, 1
1:
  addi a1, a1, 16
2:
  check_eq a0, 24, 6
  check_eq a1, 68, 7

  /* 5: nested loops with a shared end: when the inner loop 0 falls through, loop 1 is checked
     in the same commit */
  li a0, 0
  li a1, 0
  lpsetupi 1, 3, 1f
  addi a1, a1, 1
  lpsetupi 0, 5, 1f
  addi a0, a0, 1
1:
  check_eq a0, 15, 8
  check_eq a1, 3, 9

  /* 6: count 0 skips the body, count 1 runs it once */
  li a0, 0
  lpsetupi 0, 0, 1f
  addi a0, a0, 1
  addi a0, a0, 1
1:
  check_eq a0, 0, 10
  li t0, 0
  lpsetup 1, t0, 1f
  addi a0, a0, 1
1:
  check_eq a0, 0, 11
  lpsetupi 0, 1, 1f
  addi a0, a0, 5
  addi a0, a0, 7
1:
  check_eq a0, 12, 12
  csrr t0, CSR_LP0COUNT
  check_eq t0, 0, 13

  /* 7: the last instruction is a 32-bit one that straddles a fetch line (halfwords 3 and 0) */
  li a0, 0
  li a1, 0
  .balign 8
  lpsetupi 0, 6, 1f
  c.addi a0, 1
  addi32 a1, a1, 3
1:
  check_eq a0, 6, 14
  check_eq a1, 18, 15
  /* and a body that starts in the middle of a line and ends on the line's last halfword */
  li a0, 0
  .balign 8
  c.nop
  lpsetupi 1, 4, 1f
  c.addi a0, 1
1:
  check_eq a0, 4, 16

  /* 8: loop CSRs: the setup of case 7 read back, then a loop set up by CSR writes */
  csrr t0, CSR_LP1START
  la t1, 1b - 2
  bne t0, t1, fail17
  csrr t0, CSR_LP1END
  la t1, 1b
  bne t0, t1, fail17
  li a0, 0
  la t0, 3f
  csrw CSR_LP0START, t0
  la t0, 4f
  csrw CSR_LP0END, t0
  li t0, 5
  csrw CSR_LP0COUNT, t0
3:
  addi a0, a0, 1
  c.addi a0, 2
4:
  check_eq a0, 15, 18
  csrr t0, CSR_LP0COUNT
  check_eq t0, 0, 19
  csrr t0, CSR_LP0END
  check_eq_addr t0, 4b, 20

  /* 9: a branch out of the body in the fourth pass leaves the count at 7 */
  li a0, 0
  li a1, 4
  lpsetupi 0, 10, 1f
  addi a0, a0, 1
  beq a0, a1, 2f
  nop
1:
  j fail21
2:
  csrr t0, CSR_LP0COUNT
  check_eq t0, 7, 22
  csrw CSR_LP0COUNT, zero

  /* 10: a predicated-off last instruction counts as committed (a2 = 0: NZ is false) */
  li a0, 0
  li a2, 0
  lpsetupi 0, 6, 1f
  addi a0, a0, 1
  add16 a2, a2, a0, PRED_NZ
1:
  check_eq a0, 6, 23

  /* 11: an exception in the middle of the body: every pass is still a full pass */
  la t0, od_trap_rec
  sw zero, 0(t0)
  la a4, misal + 1
  li a0, 0
  li a1, 0
  lpsetupi 0, 4, 1f
  addi a0, a0, 1
  lw a2, 0(a4)
  addi a1, a1, 1
1:
  check_eq a0, 4, 24
  check_eq a1, 4, 25
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, 4, 26

  /* 12: the last instruction traps: it does not commit, the handler returns to the end, no
     back edge; the count is unchanged */
  li a0, 0
  lpsetupi 1, 3, 1f
  addi a0, a0, 1
  lw a2, 0(a4)
1:
  check_eq a0, 1, 27
  csrr t0, CSR_LP1COUNT
  check_eq t0, 3, 28
  csrw CSR_LP1COUNT, zero
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, 5, 29

  /* 13: a loop whose body calls a function outside it */
  li a0, 0
  lpsetupi 0, 3, 1f
  jal ra, bump
  nop32
1:
  check_eq a0, 30, 30

  /* 14: an end in the middle of a 32-bit instruction: no instruction ends there, so the loop
     never takes its back edge (fetch sees the end position at a first parcel, writes the line
     without the back edge and refetches the next halfword); the count stays */
  li a0, 0
  li a1, 0
  .balign 8
  lpsetupi 0, 3, 2f + 2
  addi32 a0, a0, 1
2:
  addi32 a1, a1, 1
  check_eq a0, 1, 31
  check_eq a1, 1, 32
  csrr t0, CSR_LP0COUNT
  check_eq t0, 3, 33
  csrw CSR_LP0COUNT, zero

  OD_PASS

fail17:
  OD_FAIL(17)
fail21:
  OD_FAIL(21)

bump:
  addi a0, a0, 10
  ret

  OD_SKIP_HANDLER

  .data
  .balign 8
misal:
  .word 0x12345678, 0x9abcdef0
