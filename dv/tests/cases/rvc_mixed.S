/* rvc_mixed: compressed code mixed with 32-bit instructions. Every RV32C integer instruction,
   32-bit instructions straddling 8-byte fetch lines (odd halfword alignment), branch and jump
   targets at every halfword offset of a line, c.jal/c.jr/c.jalr calls and returns.
   User-level code. */
#include "od_test.h"
  .text
  .globl main
main:
  mv s11, ra
  .balign 8
  /* a run of alternating 16/32-bit instructions: every second 32-bit one straddles a line */
  c.li a0, 1
  addi a0, a0, 2
  c.addi a0, 3
  addi a0, a0, 4
  c.slli a0, 2
  addi a0, a0, 5
  c.mv a1, a0
  lui a2, 0x12345
  c.add a1, a2
  xori a1, a1, 0x55
  check_eq a0, 45, 1
  check_eq a1, 0x12345078, 2

  /* the quadrant-1 ALU group on x8..x15 */
  li s0, 0xf0f0
  li s1, 0x0ff0
  c.and s0, s1
  check_eq s0, 0x00f0, 3
  c.or s0, s1
  check_eq s0, 0x0ff0, 4
  c.xor s0, s1
  check_eq s0, 0, 5
  li a2, 100
  li a3, 58
  c.sub a2, a3
  check_eq a2, 42, 6
  li a4, -64
  c.srai a4, 3
  check_eq a4, -8, 7
  c.srli a4, 28
  check_eq a4, 15, 8
  c.andi a4, 6
  check_eq a4, 6, 9
  c.lui a5, 0x1f
  check_eq a5, 0x1f000, 10
  c.addi16sp sp, -32
  c.addi4spn a5, sp, 16
  addi t0, sp, 16
  bne a5, t0, fail_sp
  /* stack loads and stores */
  li a0, 0x1234abcd
  c.swsp a0, 4(sp)
  c.lwsp a1, 4(sp)
  check_eq a1, 0x1234abcd, 11
  c.sw a0, 8(a5)
  c.lw a2, 8(a5)
  check_eq a2, 0x1234abcd, 12
  c.addi16sp sp, 32

  /* branch targets at halfword offsets 0, 2, 4, 6 of a line */
  li s0, 0
  j tgt0
  .balign 8
tgt0:
  c.addi s0, 1
  j tgt2
  .balign 8
  c.nop
tgt2:
  c.addi s0, 2
  j tgt4
  .balign 8
  nop
tgt4:
  c.addi s0, 4
  j tgt6
  .balign 8
  nop
  c.nop
tgt6:
  c.addi s0, 8             /* 16-bit instruction at offset 6: the last halfword of a line */
  check_eq s0, 15, 13
  /* 32-bit branch at offset 6 (straddling) taken forward, c.beqz/c.bnez taken and not */
  li s1, 0
  .balign 8
  nop
  c.nop
  beq s1, zero, 1f        /* straddles the line boundary */
  OD_FAIL(14)
1:
  c.beqz s1, 2f
  OD_FAIL(15)
2:
  c.bnez s1, fail_rvc
  li s1, 3
3:
  c.addi s1, -1
  c.bnez s1, 3b
  /* calls with c.jal (RV32) and c.jalr, returns with c.jr */
  li a0, 5
  c.jal double
  check_eq a0, 10, 16
  la t1, double
  c.jalr t1
  check_eq a0, 20, 17
  /* loop body with straddling instructions, backward branch target at odd halfword */
  li a0, 0
  li a1, 12
  .balign 8
  c.nop
4:
  addi a0, a0, 3
  c.addi a1, -1
  addi t2, a0, 0
  c.bnez a1, 4b
  check_eq a0, 36, 18
  mv ra, s11
  li a0, 0
  ret
fail_sp:
  OD_FAIL(30)
fail_rvc:
  OD_FAIL(31)

  .balign 2
double:
  c.add a0, a0
  c.jr ra
