/* pmp_lock: the lock rules of doc/pmp.rst in machine mode (locks hold until reset, so this
   program uses each entry once): a locked OFF entry freezes its own pmpcfg byte and pmpaddr
   only and still bounds the TOR entry above it; a locked TOR entry also freezes pmpaddr of the
   entry below; the other bytes of a pmpcfg write still apply; L cannot be cleared; a write
   that sets L applies in full; locked entries apply R, W and X to machine mode (loads, stores
   and fetches, first and last byte of the region and the bytes around it); unlocked entries
   and no match allow. The refetch after a PMP CSR write: the instruction right after a pmpcfg0
   write that locks its own word without X takes the instruction access fault. On npu-control
   (8 entries, probed) also: a locked X-only entry (fetch allowed, load and store denied) and a
   locked TOR entry 7 protecting pmpaddr6. Expected values worked by hand. */
#include "od_test.h"
#include "od_pmp_test.h"
  .option norvc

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
  OD_TRAP_INIT pmp_handler
  li s11, 0
  la a0, xl
  /* entry 2 locked OFF with pmpaddr2 = xl >> 2, the base of entry 3 */
  pmp_word t0, xl
  csrw pmpaddr2, t0
  li t0, PMP_L << 16
  csrw pmpcfg0, t0
  csrr t0, pmpcfg0
  check_eq t0, 0x00800000, 1
  li t0, 0x1234
  csrw pmpaddr2, t0          /* ignored: entry 2 locked */
  csrr t0, pmpaddr2
  pmp_word t1, xl
  bne t0, t1, f2
  li t0, 0x5678
  csrw pmpaddr1, t0          /* written: entry 1 unlocked, entry 2 locked but OFF */
  csrr t0, pmpaddr1
  check_eq t0, 0x5678, 3
  /* entry 3 TOR [xl, xl + 64) R, locked, in a write that also sets entries 0 and 1 and tries
     entry 2 */
  pmp_word t0, xl, 64
  csrw pmpaddr3, t0
  pmp_word t0, xw
  csrw pmpaddr1, t0
  li t0, (PMP_L | PMP_TOR | PMP_R) << 24 | 0x1f << 16 | (PMP_NA4 | PMP_R | PMP_W) << 8
  csrw pmpcfg0, t0
  csrr t0, pmpcfg0
  check_eq t0, 0x89801300, 4
  li t0, 0x1f1f1f1f          /* entries 0 and 1 change, 2 and 3 keep */
  csrw pmpcfg0, t0
  csrr t0, pmpcfg0
  check_eq t0, 0x89801f1f, 5
  csrw pmpcfg0, zero         /* L is not cleared */
  csrr t0, pmpcfg0
  check_eq t0, 0x89800000, 6
  li t0, 0x77
  csrw pmpaddr3, t0          /* ignored: entry 3 locked */
  csrw pmpaddr2, t0          /* ignored: locked, and the base of locked TOR entry 3 */
  csrr t0, pmpaddr3
  pmp_word t1, xl, 64
  bne t0, t1, f7
  csrr t0, pmpaddr2
  pmp_word t1, xl
  bne t0, t1, f7
  /* machine mode and locked TOR R: loads allowed, stores denied, at both ends */
  ok 10, lw t0, 0(a0)
  ok 11, lbu t0, 63(a0)
  bad EXC_STORE_ACCESS, xl, 12, sw t0, 0(a0)
  bad EXC_STORE_ACCESS, xl+63, 13, sb t0, 63(a0)
  bad EXC_STORE_ACCESS, xl+62, 14, sh t0, 62(a0)
  ok 15, sb t0, 64(a0)       /* first byte after: no match */
  ok 16, sb t0, -1(a0)       /* last byte before */
  lw t0, 0(a0)
  check_eq t0, 0xc0de0000, 17
  lw t0, 60(a0)
  check_eq t0, 0xc0de000f, 18
  /* entry 1 (NA4 R W, unlocked) locked by a write that also changes its mode and permission:
     NA4 R | L over xw */
  li t0, (PMP_L | PMP_NA4 | PMP_R) << 8
  csrw pmpcfg0, t0
  csrr t0, pmpcfg0
  check_eq t0, 0x89809100, 20
  la a1, xw
  ok 21, lw t0, 0(a1)
  bad EXC_STORE_ACCESS, xw, 22, sw t0, 0(a1)
  ok 23, sw t0, 4(a1)
  li t0, 0x99
  csrw pmpaddr1, t0
  csrr t0, pmpaddr1
  pmp_word t1, xw
  bne t0, t1, f24

  /* npu-control only (8 entries): entry 4 X | L over lk_fn, entry 7 TOR | L */
  li t0, 1
  csrw pmpaddr7, t0
  csrr t0, pmpaddr7
  beqz t0, 3f
  pmp_napot t0, lk_fn, 16
  csrw pmpaddr4, t0
  li t0, 0x90000000 >> 2
  csrw pmpaddr6, t0
  li t0, 0x90001000 >> 2
  csrw pmpaddr7, t0
  li t0, (PMP_L | PMP_TOR | PMP_R | PMP_W) << 24 | (PMP_L | PMP_NAPOT | PMP_X)
  csrw pmpcfg1, t0
  csrr t0, pmpcfg1
  check_eq t0, 0x8b00009c, 30
  li a2, 3
  ok 31, call lk_fn
  check_eq a2, 4, 32
  bad EXC_LOAD_ACCESS, lk_fn, 33, lw t0, lk_fn
  la t1, lk_fn
  bad EXC_STORE_ACCESS, lk_fn+4, 34, sw t0, 4(t1)
  li t0, 0x55
  csrw pmpaddr6, t0          /* ignored: base of locked TOR entry 7 */
  csrw pmpaddr5, t0          /* written */
  csrr t0, pmpaddr6
  check_eq t0, 0x24000000, 35
  csrr t0, pmpaddr5
  check_eq t0, 0x55, 36
  /* entry 7: TOR [0x9000_0000, 0x9000_1000) R W locked: stores allowed, fetch denied */
  li t1, 0x90000ffc
  ok 37, sw t0, 0(t1)
  li s2, 0x90000ffc
  probe jalr ra, 0(t1)
  expect_fault EXC_INSTR_ACCESS, s2, 38
3:
  /* refetch: entry 0 NAPOT 16 over rf_blk, locked R only, written by the instruction just
     before rf_blk: the next instruction is fetched again and faults */
  pmp_napot t0, rf_blk, 16
  csrw pmpaddr0, t0
  csrr t1, pmpcfg0
  ori t0, t1, PMP_L | PMP_NAPOT | PMP_R
  li s10, 0
  la s11, rf_resume
  j rf_pre

f2:
  pmp_fail 2
f7:
  pmp_fail 7
f24:
  pmp_fail 24

  .balign 16
rf_pre:
  nop
  nop
  nop
  csrw pmpcfg0, t0
rf_blk:
  li a0, 40                  /* must not execute */
  j od_finish
  nop
  nop
rf_resume:
  li s11, 0
  la t5, rf_blk
  li t6, EXC_INSTR_ACCESS
  bne s10, t6, f41
  bne s9, t5, f41
  bne s8, t5, f41
  /* the locked R-only entry 0: loads allowed, stores and fetches denied in machine mode */
  ok 42, lw t0, rf_blk
  la t1, rf_blk
  bad EXC_STORE_ACCESS, rf_blk+8, 43, sw t0, 8(t1)
  bad EXC_INSTR_ACCESS, rf_blk+8, 44, jalr ra, 8(t1)
  OD_PASS
f41:
  pmp_fail 41

  .balign 16
lk_fn:
  addi a2, a2, 1
  ret
  nop
  nop

  PMP_HANDLER

  .data
  .balign 64
  .word 0
xl:
  .set k, 0
  .rept 16
  .word 0xc0de0000 + k
  .set k, k + 1
  .endr
  .word 0
  .balign 8
xw:
  .word 0x600d600d, 0
