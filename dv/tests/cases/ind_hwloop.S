/* ind_hwloop: hardware loops from the loop setup and loop semantics of doc/isa.rst and the
   hardware-loop page (doc/hwloop.rst), written from the specification only. Every committed
   instruction is compared with the reference model by the scoreboard; the program also checks
   the values worked out by hand from the loop semantics.
    1  nesting: loop 1 outer, loop 0 inner (LPSETUP count from a register)
    2  nesting: loop 0 outer, loop 1 inner (separate ends)
    3  loop 0 outer and loop 1 inner with a shared end: loop 0 is checked first, so the inner
       loop 1 only iterates after loop 0 has fallen through
    4  count 0 by LPSETUP (x0 and a zero register) and LPSETUPI: body skipped
    5  count 1: one pass, count reads 0 after it
    6  large counts: LPSETUPI 1023, LPSETUP 65537 (bit 16 of the count), LPSETUP 0x80000000
       left by a branch in pass 10 (the count reads 0x80000000 - 9)
    7  body of one 32-bit instruction, one 16-bit instruction, one bundle (two 32-bit ALU
       instructions in one fetch line)
    8  branch out of the body, then a jump back into the middle of the still active body
    9  a taken branch as the last instruction of the body leaves the count unchanged
   10  loop end on a 16-bit instruction at the last halfword of a fetch line, on a 16-bit
       instruction at the first halfword of a line, on a 32-bit instruction filling the second
       half of a line; a one-parcel body at a line end; a body starting at a line end
   11  LPSETUPI with a static predicate that is false: no loop, the body runs once
   12  the same loop body copied to AXI space and run from there (fetch through the BIU)
   Failure codes: the number of the failing check. */
#include "od_test.h"

/* 32-bit forms that the assembler never compresses, for exact body layouts */
.macro addi32 rd, rs1, imm
  .insn i 0x13, 0, \rd, \rs1, \imm
.endm
.macro nop32
  .insn i 0x13, 0, x0, x0, 0
.endm

#define AXI_CODE 0x80002000

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT

  /* 1: loop 1 outer (4 passes), loop 0 inner (count 6 from a register) */
  li a0, 0
  li a1, 0
  li t0, 6
  lpsetupi 1, 4, 2f
  addi32 a1, a1, 1
  lpsetup 0, t0, 1f
  addi32 a0, a0, 1
  c.addi a0, 2
1:
  addi32 a1, a1, 100
2:
  check_eq a0, 72, 1
  check_eq a1, 404, 2
  csrr t1, CSR_LP0COUNT
  check_eq t1, 0, 3
  csrr t1, CSR_LP1COUNT
  check_eq t1, 0, 4

  /* 2: loop 0 outer (3 passes), loop 1 inner (5 passes) */
  li a0, 0
  li a1, 0
  lpsetupi 0, 3, 2f
  addi32 a1, a1, 1
  lpsetupi 1, 5, 1f
  c.addi a0, 1
1:
  c.addi a1, 8
2:
  check_eq a0, 15, 5
  check_eq a1, 27, 6

  /* 3: loop 0 outer (3), loop 1 inner (4), shared end. Passes of the end: outer passes 1 and
     2 take loop 0's back edge; in pass 3 loop 0 falls through and loop 1 is checked in the
     same commit: its 3 further back edges run the body 3 more times. Body 1 + 1 + 4 = 6. */
  li a0, 0
  li a1, 0
  lpsetupi 0, 3, 1f
  addi32 a1, a1, 1
  lpsetupi 1, 4, 1f
  addi32 a0, a0, 1
1:
  check_eq a0, 6, 7
  check_eq a1, 3, 8
  csrr t1, CSR_LP1COUNT
  check_eq t1, 0, 9

  /* 4: count 0 skips the body */
  li a0, 0
  lpsetup 0, zero, 1f
  addi32 a0, a0, 1
1:
  li t0, 0
  lpsetup 1, t0, 1f
  addi32 a0, a0, 1
  c.addi a0, 1
1:
  lpsetupi 0, 0, 1f
  addi32 a0, a0, 1
1:
  check_eq a0, 0, 10
  csrr t1, CSR_LP0END
  check_eq_addr t1, 1b, 11

  /* 5: count 1 */
  li a0, 0
  li t0, 1
  lpsetup 1, t0, 1f
  addi32 a0, a0, 3
  c.addi a0, 4
1:
  check_eq a0, 7, 12
  csrr t1, CSR_LP1COUNT
  check_eq t1, 0, 13

  /* 6: large counts */
  li a0, 0
  lpsetupi 0, 1023, 1f
  c.addi a0, 1
1:
  check_eq a0, 1023, 14
  li a0, 0
  li t0, 65537
  lpsetup 1, t0, 1f
  c.addi a0, 1
1:
  check_eq a0, 65537, 15
  li a0, 0
  li a2, 10
  li t0, 0x80000000
  lpsetup 0, t0, 1f
  addi32 a0, a0, 1
  beq a0, a2, 2f
  nop32
1:
  j fail16
2:
  csrr t1, CSR_LP0COUNT
  check_eq t1, 0x7ffffff7, 17
  csrw CSR_LP0COUNT, zero

  /* 7: one-instruction bodies (32- and 16-bit) and a one-bundle body (two independent 32-bit
     ALU instructions filling one fetch line) */
  li a0, 0
  lpsetupi 1, 9, 1f
  addi32 a0, a0, 5
1:
  check_eq a0, 45, 18
  li a0, 0
  lpsetupi 0, 11, 1f
  c.addi a0, 3
1:
  check_eq a0, 33, 19
  li a0, 0
  li a1, 0
  .balign 8
  nop32
  lpsetupi 0, 20, 1f
  addi32 a0, a0, 1
  addi32 a1, a1, 2
1:
  check_eq a0, 20, 20
  check_eq a1, 40, 21

  /* 8: branch out of the body in pass 2 (count 4 left), then a jump into the middle of the
     still active body: the end takes the back edge; passes a0 = 3, 4, 5 follow */
  li a0, 0
  li a1, 0
  li a2, 2
  lpsetupi 0, 5, 1f
  addi32 a0, a0, 1
  beq a0, a2, 2f
3:
  addi32 a1, a1, 1
1:
  j 4f
2:
  csrr t1, CSR_LP0COUNT
  check_eq t1, 4, 22
  j 3b
4:
  check_eq a0, 5, 23
  check_eq a1, 5, 24
  csrr t1, CSR_LP0COUNT
  check_eq t1, 0, 25

  /* 9: a taken branch as the last instruction leaves the count unchanged: blt is taken for
     a0 = 1..9; at 10, 11, 12 it falls through and the count goes 3, 2, 1 -> 0 */
  li a0, 0
  li a5, 10
  lpsetupi 1, 3, 1f
2:
  addi32 a0, a0, 1
  blt a0, a5, 2b
1:
  check_eq a0, 12, 26

  /* 10: loop ends at fetch-line positions */
  /* a: 16-bit last instruction at the last halfword of a line (line offsets 0..7) */
  li a0, 0
  li a1, 0
  .balign 8
  c.nop                        /* line offsets 0..1 */
  lpsetupi 0, 7, 1f            /* 2..5 */
  addi32 a1, a1, 2             /* 6..9 */
  c.addi a0, 1                 /* 10..11 */
  c.addi a0, 2                 /* 12..13 */
  c.addi a0, 1                 /* 14..15: line end */
1:
  check_eq a0, 28, 27
  check_eq a1, 14, 28
  /* b: 16-bit last instruction at the first halfword of a line */
  li a0, 0
  .balign 8
  lpsetupi 1, 6, 1f            /* 0..3 */
  c.addi a0, 1                 /* 4..5 */
  c.addi a0, 1                 /* 6..7 */
  c.addi a0, 1                 /* 8..9: the first halfword of the next line */
1:
  check_eq a0, 18, 29
  /* c: 32-bit last instruction filling the second half of a line */
  li a0, 0
  .balign 8
  lpsetupi 0, 5, 1f            /* 0..3 */
  addi32 a0, a0, 3             /* 4..7 */
  addi32 a0, a0, 4             /* 8..11 */
  addi32 a0, a0, 5             /* 12..15: line end */
1:
  check_eq a0, 60, 30
  /* d: one 16-bit body at the last halfword of a line */
  li a0, 0
  .balign 8
  c.nop
  lpsetupi 1, 13, 1f           /* 2..5 */
  c.addi a0, 2                 /* 6..7 */
1:
  check_eq a0, 26, 31
  /* e: the body starts at a line end and crosses into the next line */
  li a0, 0
  .balign 8
  c.nop                        /* 0..1 */
  lpsetupi 0, 4, 1f            /* 2..5 */
  c.addi a0, 1                 /* 6..7: the body starts at the line's last halfword */
  addi32 a0, a0, 2             /* next line */
1:
  check_eq a0, 12, 32

  /* 11: a predicated-off LPSETUPI (f[1] clear, predicate "f[1] set"): no loop */
  flclr 1
  li a0, 0
  lpsetupi 0, 8, 1f, PRED_F(1)
  addi32 a0, a0, 1
1:
  check_eq a0, 1, 33
  csrr t1, CSR_LP0COUNT
  check_eq t1, 0, 34

  /* 12: the nested body of case 1 run from AXI space */
  li s0, AXI_CODE
  la s1, axi_body
  la s2, axi_body_end
1:
  lw t0, 0(s1)
  sw t0, 0(s0)
  addi s1, s1, 4
  addi s0, s0, 4
  bltu s1, s2, 1b
  fence.i
  li a0, 0
  li a1, 0
  li t0, 6
  li t1, AXI_CODE
  jalr t1
  check_eq a0, 72, 35
  check_eq a1, 404, 36
  li a0, 0
  la t1, axi_single
  la t2, axi_body
  sub t1, t1, t2
  li t2, AXI_CODE
  add t1, t1, t2
  jalr t1
  check_eq a0, 300, 37

  OD_PASS

fail16:
  OD_FAIL(16)

  /* position-independent code copied to AXI space (case 12) */
  .balign 8
axi_body:
  lpsetupi 1, 4, 2f
  addi32 a1, a1, 1
  lpsetup 0, t0, 1f
  addi32 a0, a0, 1
  c.addi a0, 2
1:
  addi32 a1, a1, 100
2:
  ret
  .balign 4
axi_single:
  lpsetupi 0, 100, 1f
  addi32 a0, a0, 3
1:
  ret
  .balign 4
axi_body_end:
