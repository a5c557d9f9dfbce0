/* pmp_match: address matching and the decision rules of doc/pmp.rst in user and machine mode,
   with unlocked entries (entries 0..3, so that both configurations run the same program).
   Entry 0 is TOR with base 0 over the code (R X, up to tor_top in the ITCM data after the
   code). User mode: the first and last byte inside and the first byte outside of TOR (base 0
   and chained), NA4 and NAPOT regions of every size from 8 bytes to 2^31 (X DTCM, then AXI
   space), 2^32 and the whole space; empty TOR; the lowest entry deciding; R, W and X one at a
   time (X on ITCM code outside entry 0); no matching entry denies loads, stores and fetches.
   Every access size (LB, LBU, LH, LHU, LW, SB, SH, SW, address-register loads and stores) at a
   region boundary; misaligned accesses trap as misaligned before the PMP. Machine mode: an
   unlocked matching entry without the permission and no match both allow. Expected causes
   and mtval values are worked by hand from the specification. */
#include "od_test.h"
#include "od_pmp_test.h"
  .option norvc

/* probe an instruction expected to complete, or to trap with cause c at symbol address */
.macro ok code, insn:vararg
  probe \insn
  expect_ok \code
.endm
.macro bad c, sym, code, insn:vararg
  probe \insn
  la t5, \sym
  expect_fault \c, t5, \code
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_TRAP_INIT pmp_handler
  li s11, 0
  /* entry 0: TOR [0, tor_top) R X */
  pmp_word t0, tor_top
  csrw pmpaddr0, t0
  li t0, PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  la a0, xb
  la a1, yb
  to_user u1
u1:
  /* TOR base 0: first byte, last bytes, first byte outside */
  ok 1, lbu t0, 0(zero)
  la t1, tor_top
  ok 2, lw t0, -4(t1)
  ok 3, lbu t0, -1(t1)
  bad EXC_LOAD_ACCESS, tor_top, 4, lbu t0, 0(t1)
  bad EXC_STORE_ACCESS, tor_top-4, 5, sw t0, -4(t1)   /* R X only */
  /* no matching entry: X DTCM, Y DTCM, the ITCM function outside entry 0 */
  bad EXC_LOAD_ACCESS, xb, 6, lw t0, 0(a0)
  bad EXC_STORE_ACCESS, yb, 7, sb t0, 0(a1)
  bad EXC_INSTR_ACCESS, xfunc, 8, jal ra, xfunc
  to_machine
  /* machine mode, no match: allowed */
  lw t0, 0(a0)
  sw t0, 0(a1)
  li a2, 5
  call xfunc
  check_eq a2, 6, 9

  /* NAPOT of every size from 8 bytes to 2^31 with R: in X DTCM (xb, 256 bytes aligned) up to
     256 bytes, then at 0x8000_0000 in AXI space; probes b - 1, b, b + size - 1, b + size */
  li s3, 8
2:
  li s2, 0x80000000
  li t0, 256
  bgtu s3, t0, 3f
  la s2, xb
3:
  srli t0, s2, 2
  srli t1, s3, 3
  addi t1, t1, -1
  or t0, t0, t1
  csrw pmpaddr1, t0
  li t0, (PMP_NAPOT | PMP_R) << 8 | PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  addi s4, s2, -1
  add s6, s2, s3
  addi s5, s6, -1
  li t0, 0x5a
  sb t0, 0(s4)              /* AXI bytes read back as written (machine mode allowed) */
  sb t0, 0(s2)
  sb t0, 0(s5)
  sb t0, 0(s6)
  to_user u2
u2:
  probe lbu t0, 0(s2)
  expect_ok 10
  probe lbu t0, 0(s5)
  expect_ok 11
  probe lbu t0, 0(s4)
  expect_fault EXC_LOAD_ACCESS, s4, 12
  beqz s6, 4f               /* 2^31 at 0x8000_0000: nothing above */
  probe lbu t0, 0(s6)
  expect_fault EXC_LOAD_ACCESS, s6, 13
4:
  probe sb t0, 0(s2)
  expect_fault EXC_STORE_ACCESS, s2, 14
  to_machine
  li t0, 0x80000000
  beq s3, t0, 12f           /* up to 2^31 */
  slli s3, s3, 1
  j 2b
12:
  /* 2^32 (pmpaddr1 = 0x1FFF_FFFF) and the whole space (all ones) */
  li s4, 0xffffffff
  li t0, 0x77
  sb t0, 0(s4)
  li t0, 0x1fffffff
  csrw pmpaddr1, t0
  to_user u3
u3:
  ok 15, lbu t0, 0(s4)
  ok 16, lw t0, 0(a1)
  to_machine
  li t0, -1
  csrw pmpaddr1, t0
  to_user u4
u4:
  ok 17, lbu t0, 0(s4)
  ok 18, lw t0, 0(a0)
  bad EXC_STORE_ACCESS, yb+4, 19, sw t0, 4(a1)
  to_machine

  /* NA4 R W at xb + 8 */
  pmp_word t0, xb, 8
  csrw pmpaddr1, t0
  li t0, (PMP_NA4 | PMP_R | PMP_W) << 8 | PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  to_user u5
u5:
  ok 20, lw t0, 8(a0)
  ok 21, lbu t0, 11(a0)
  ok 22, sh t0, 10(a0)
  bad EXC_LOAD_ACCESS, xb+7, 23, lbu t0, 7(a0)
  bad EXC_LOAD_ACCESS, xb+12, 24, lbu t0, 12(a0)
  bad EXC_STORE_ACCESS, xb+12, 25, sw t0, 12(a0)
  to_machine

  /* TOR chain: entry 1 OFF (bound xb + 16), entry 2 TOR to xb + 48 R W; every access size at
     both ends */
  pmp_word t0, xb, 16
  csrw pmpaddr1, t0
  pmp_word t0, xb, 48
  csrw pmpaddr2, t0
  li t0, (PMP_TOR | PMP_R | PMP_W) << 16 | PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  la t0, xb + 44
  arwr 0, ARSEL_A, t0
  li t0, 4
  arwr 0, ARSEL_M, t0
  la t0, xb + 16
  arwr 1, ARSEL_A, t0
  li t0, -2
  arwr 1, ARSEL_M, t0
  to_user u6
u6:
  ok 30, lb t0, 16(a0)
  ok 31, lbu t0, 47(a0)
  ok 32, lh t0, 46(a0)
  ok 33, lhu t0, 16(a0)
  ok 34, lw t0, 44(a0)
  ok 35, sb t0, 47(a0)
  ok 36, sh t0, 46(a0)
  ok 37, sw t0, 16(a0)
  bad EXC_LOAD_ACCESS, xb+15, 38, lb t0, 15(a0)
  bad EXC_LOAD_ACCESS, xb+48, 39, lbu t0, 48(a0)
  bad EXC_LOAD_ACCESS, xb+14, 40, lh t0, 14(a0)
  bad EXC_LOAD_ACCESS, xb+48, 41, lhu t0, 48(a0)
  bad EXC_LOAD_ACCESS, xb+12, 42, lw t0, 12(a0)
  bad EXC_STORE_ACCESS, xb+48, 43, sb t0, 48(a0)
  bad EXC_STORE_ACCESS, xb+14, 44, sh t0, 14(a0)
  bad EXC_STORE_ACCESS, xb+48, 45, sw t0, 48(a0)
  /* misaligned: cause 4 / 6 before the PMP, inside and outside the region */
  bad EXC_LOAD_MISALIGNED, xb+45, 46, lh t0, 45(a0)
  bad EXC_LOAD_MISALIGNED, xb+49, 47, lw t0, 49(a0)
  bad EXC_STORE_MISALIGNED, xb+13, 48, sh t0, 13(a0)
  /* address registers: the access address is checked (a0 post-modify from xb + 44: allowed,
     then xb + 48 denied without a pointer update; a1 post-modify from xb + 16 to xb + 14, a
     pre-modify access at xb + 12 denied, indexed stores at xb + 44 and xb + 48) */
  ok 49, arlw t0, 0, AM_POSTM
  bad EXC_LOAD_ACCESS, xb+48, 50, arlw t0, 0, AM_POSTM
  bad EXC_STORE_ACCESS, xb+48, 51, arsb t0, 0, AM_POSTM
  ok 52, arlh t0, 1, AM_POSTM
  bad EXC_LOAD_ACCESS, xb+12, 53, arlhu t0, 1, AM_PREM
  ok 54, arsh t0, 1, AM_IDXI, 15
  bad EXC_STORE_ACCESS, xb+48, 55, arsh t0, 1, AM_IDXI, 17
  /* empty TOR range is tested below; the lowest entry decides: entry 0 covers tor_top - 4 */
  to_machine
  arrd t0, 0, ARSEL_A
  check_eq_addr t0, xb + 48, 56
  arrd t0, 1, ARSEL_A
  check_eq_addr t0, xb + 14, 57
  /* empty TOR (pmpaddr1 = pmpaddr2) and inverted TOR: nothing matches */
  pmp_word t0, xb, 48
  csrw pmpaddr1, t0
  to_user u7
u7:
  bad EXC_LOAD_ACCESS, xb+16, 58, lw t0, 16(a0)
  to_machine
  pmp_word t0, xb, 64
  csrw pmpaddr1, t0
  to_user u8
u8:
  bad EXC_LOAD_ACCESS, xb+56, 59, lw t0, 56(a0)
  to_machine

  /* priority: entry 1 NAPOT 16 at xb without permission, entry 2 NAPOT 256 at xb R W: the
     lower entry decides for xb..xb+15 */
  pmp_napot t0, xb, 16
  csrw pmpaddr1, t0
  pmp_napot t0, xb, 256
  csrw pmpaddr2, t0
  li t0, (PMP_NAPOT | PMP_R | PMP_W) << 16 | PMP_NAPOT << 8 | PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  to_user u9
u9:
  bad EXC_LOAD_ACCESS, xb+12, 60, lw t0, 12(a0)
  bad EXC_STORE_ACCESS, xb, 61, sb t0, 0(a0)
  ok 62, lw t0, 16(a0)
  ok 63, sw t0, 252(a0)
  to_machine
  /* machine mode: unlocked matching entry without permission allows */
  lw t0, 12(a0)
  sw t0, 0(a0)

  /* R, W, X one at a time: entry 1 NAPOT 16 over xfunc (ITCM, above entry 0), entry 2 NAPOT
     over xb; W alone is stored as no permission (R = 0, W = 1 reserved) */
  pmp_napot t0, xfunc, 16
  csrw pmpaddr1, t0
  pmp_napot t0, xb, 64
  csrw pmpaddr2, t0
  li s2, 0                  /* permission index: R, W, X, R W, R X */
  la s3, perms
5:
  lbu t0, 0(s3)
  slli t1, t0, 16
  slli t0, t0, 8
  or t0, t0, t1
  li t1, (PMP_NAPOT << 16) | (PMP_NAPOT << 8) | PMP_TOR | PMP_R | PMP_X
  or t0, t0, t1
  csrw pmpcfg0, t0
  csrr t0, pmpcfg0
  srli s4, t0, 8
  andi s4, s4, 7            /* stored permission of entry 1 */
  li a2, 1
  to_user u10
u10:
  andi t2, s4, PMP_R
  beqz t2, 6f
  ok 70, lw t0, 0(a0)
  ok 71, lbu t0, 0(s3)      /* ITCM data: entry 0 R */
  j 7f
6:
  bad EXC_LOAD_ACCESS, xb, 72, lw t0, 0(a0)
7:
  andi t2, s4, PMP_W
  beqz t2, 8f
  ok 73, sw t0, 4(a0)
  j 9f
8:
  bad EXC_STORE_ACCESS, xb+4, 74, sw t0, 4(a0)
9:
  andi t2, s4, PMP_X
  beqz t2, 10f
  probe jal ra, xfunc
  expect_ok 75
  check_eq a2, 2, 76
  j 11f
10:
  bad EXC_INSTR_ACCESS, xfunc, 77, jal ra, xfunc
11:
  to_machine
  addi s3, s3, 1
  addi s2, s2, 1
  li t0, 5
  bne s2, t0, 5b
  /* machine mode runs xfunc although its unlocked entry has no X */
  li t0, (PMP_NAPOT | PMP_R) << 8 | PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  li a2, 7
  call xfunc
  check_eq a2, 8, 78
  OD_PASS

  PMP_HANDLER

  .section .rodata
perms:
  .byte PMP_R, PMP_W, PMP_X, PMP_R | PMP_W, PMP_R | PMP_X
  .balign 4

  /* ITCM data after the code: the end of entry 0, then a function outside entry 0 */
  .section .idata, "aw", @progbits
  .balign 16
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444
tor_top:
  .word 0x55555555, 0x66666666, 0x77777777, 0x88888888
xfunc:
  addi a2, a2, 1
  ret
  .word 0, 0

  .data
  .balign 256
xb:
  .fill 64, 4, 0x13572468

  .section .ydata, "aw", @progbits
  .balign 16
yb:
  .word 1, 2, 3, 4
