/* pmp_data: denied loads and stores in user mode (doc/pmp.rst, loads and stores): a denied
   store never reaches memory and leaves no store-buffer entry (read back right after it,
   after allowed stores to the same word still in the buffer, and after a PMP change that does
   not drain the buffer); the dual X/Y load with one half denied, both denied, and the fault
   order against misaligned pointers (no register and no pointer written); loads and stores to
   AXI space allowed inside and denied outside a region (the denied store is absent when read
   back); the core-local region: user-mode accesses without an entry denied (cause 5 / 7,
   never performed), in machine mode a mapped register read and an unmapped offset's region
   fault (cause 5). Entries 0..3: 0 TOR code (R X),
   1 NAPOT over xb, 2 NAPOT over yb, 3 NAPOT 4 KiB at 0x8000_0000. Expected values worked by
   hand. */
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

/* pmpcfg0 with entry 0 TOR R X and the given bytes for entries 1, 2, 3 */
.macro set_cfg0 e1, e2, e3
  li t0, ((\e3) << 24) | ((\e2) << 16) | ((\e1) << 8) | PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_TRAP_INIT pmp_handler
  li s11, 0
  pmp_word t0, tor_top
  csrw pmpaddr0, t0
  pmp_napot t0, xb, 256
  csrw pmpaddr1, t0
  pmp_napot t0, yb, 256
  csrw pmpaddr2, t0
  li t0, 0x20000000 | 0x1ff  /* 0x8000_0000, 4 KiB */
  csrw pmpaddr3, t0
  set_cfg0 PMP_NAPOT | PMP_R | PMP_W, PMP_NAPOT | PMP_R, PMP_NAPOT | PMP_R | PMP_W
  la a0, xb
  la a1, yb
  li a4, 0x80000000
  li a5, 0x80001000
  /* machine mode: AXI words inside and just outside entry 3 */
  li t0, 0x0a0a0a0a
  sw t0, 0(a4)
  li t0, 0x0b0b0b0b
  sw t0, 0(a5)
  li t0, 0x0c0c0c0c
  sw t0, -4(a4)
  li s2, 0x11111111
  li s3, 0x22222222
  li s4, 0x33333333
  to_user u1
u1:
  /* allowed stores to xb (in the store buffer), denied stores to the R-only yb */
  ok 1, sw s2, 0(a0)
  ok 2, sw s3, 4(a0)
  bad EXC_STORE_ACCESS, yb, 3, sw s4, 0(a1)
  lw t0, 0(a1)              /* the store is not forwarded: the initial value */
  check_eq t0, 0x76543210, 4
  bad EXC_STORE_ACCESS, yb+6, 5, sh s4, 6(a1)
  bad EXC_STORE_ACCESS, yb+9, 6, sb s4, 9(a1)
  lw t0, 4(a1)
  check_eq t0, 0x76543211, 7
  lw t0, 8(a1)
  check_eq t0, 0x76543212, 8
  lw t0, 0(a0)
  check_eq t0, 0x11111111, 9
  lw t0, 4(a0)
  check_eq t0, 0x22222222, 10
  /* allowed store, then the same word made read-only: a later store is denied and the word
     keeps the allowed store's value (the PMP write does not drain the buffer) */
  ok 11, sw s4, 8(a0)
  to_machine
  set_cfg0 PMP_NAPOT | PMP_R, PMP_NAPOT | PMP_R, PMP_NAPOT | PMP_R | PMP_W
  to_user u2
u2:
  bad EXC_STORE_ACCESS, xb+8, 12, sw s2, 8(a0)
  lw t0, 8(a0)
  check_eq t0, 0x33333333, 13
  /* AXI space: inside entry 3 allowed, the words below and above denied */
  lw t0, 0(a4)
  check_eq t0, 0x0a0a0a0a, 14
  ok 15, sw s2, 4(a4)
  lw t0, 4(a4)
  check_eq t0, 0x11111111, 16
  bad EXC_LOAD_ACCESS, 0x80001000, 17, lw t0, 0(a5)
  bad EXC_STORE_ACCESS, 0x80001000, 18, sw s3, 0(a5)
  bad EXC_LOAD_ACCESS, 0x7ffffffc, 19, lw t0, -4(a4)
  bad EXC_STORE_ACCESS, 0x7ffffffe, 20, sh s3, -2(a4)
  bad EXC_INSTR_ACCESS, 0x80000000, 21, jalr ra, 0(a4)
  /* core-local region (CTRL of sources 0 and 1): no entry denies user mode, cause 5 / 7, mtval
     the address; the denied store never reaches the register port */
  li t1, 0x00040000
  bad EXC_LOAD_ACCESS, 0x00040000, 22, lw t0, 0(t1)
  bad EXC_STORE_ACCESS, 0x00040004, 23, sw t0, 4(t1)
  to_machine
  /* the denied AXI stores are absent; machine mode reaches the words (no entry locked) */
  lw t0, 0(a5)
  check_eq t0, 0x0b0b0b0b, 24
  lw t0, -4(a4)
  check_eq t0, 0x0c0c0c0c, 25
  /* machine mode: no match allows the INFO register (offset 0xC00); an unmapped offset takes
     the region rule's access fault */
  li t1, 0x00040C00
  ok 26, lw t0, 0(t1)
  li t1, 0x00044000
  bad EXC_LOAD_ACCESS, 0x00044000, 29, lw t0, 0(t1)
  lw t0, 0(a1)
  check_eq t0, 0x76543210, 27
  lw t0, 8(a0)
  check_eq t0, 0x33333333, 28

  /* dual X/Y load: a0 -> xb, a1 -> yb through address registers 0 (X) and 1 (Y) */
  li t0, 4
  arwr 0, ARSEL_M, t0
  arwr 1, ARSEL_M, t0
  la t0, xb + 16
  arwr 0, ARSEL_A, t0
  la t0, yb + 16
  arwr 1, ARSEL_A, t0
  li s5, 0x5555
  li s6, 0x6666
  to_user u3
u3:
  /* both allowed (entry 1 R, entry 2 R) */
  mv t1, s5
  mv t2, s6
  ok 30, dld t1, t2, 0, 1
  check_eq t1, 0x2468ace4, 31
  check_eq t2, 0x76543214, 32
  to_machine
  set_cfg0 PMP_NAPOT | PMP_R, PMP_NAPOT, PMP_NAPOT | PMP_R | PMP_W
  to_user u4
u4:
  /* Y half denied: mtval = Y address, no register, no pointer */
  mv t1, s5
  mv t2, s6
  bad EXC_LOAD_ACCESS, yb+20, 33, dld t1, t2, 0, 1
  check_eq t1, 0x5555, 34
  check_eq t2, 0x6666, 35
  to_machine
  arrd t0, 0, ARSEL_A
  check_eq_addr t0, xb + 20, 36
  arrd t0, 1, ARSEL_A
  check_eq_addr t0, yb + 20, 37
  set_cfg0 PMP_NAPOT, PMP_NAPOT | PMP_R, PMP_NAPOT | PMP_R | PMP_W
  to_user u5
u5:
  bad EXC_LOAD_ACCESS, xb+20, 38, dld t1, t2, 0, 1
  to_machine
  set_cfg0 PMP_NAPOT, PMP_NAPOT, PMP_NAPOT | PMP_R | PMP_W
  to_user u6
u6:
  bad EXC_LOAD_ACCESS, xb+20, 39, dld t1, t2, 0, 1      /* both denied: X first */
  to_machine
  /* X denied with a misaligned Y pointer: X access fault first; X misaligned first of all */
  la t0, yb + 23
  arwr 1, ARSEL_A, t0
  to_user u7
u7:
  bad EXC_LOAD_ACCESS, xb+20, 40, dld t1, t2, 0, 1
  to_machine
  set_cfg0 PMP_NAPOT | PMP_R, PMP_NAPOT, PMP_NAPOT | PMP_R | PMP_W
  to_user u8
u8:
  bad EXC_LOAD_MISALIGNED, yb+23, 41, dld t1, t2, 0, 1   /* X allowed, Y misaligned */
  to_machine
  la t0, xb + 21
  arwr 0, ARSEL_A, t0
  set_cfg0 PMP_NAPOT, PMP_NAPOT, PMP_NAPOT | PMP_R | PMP_W
  to_user u9
u9:
  bad EXC_LOAD_MISALIGNED, xb+21, 42, dld t1, t2, 0, 1
  to_machine
  /* the dual load allowed again */
  la t0, yb + 24
  arwr 1, ARSEL_A, t0
  la t0, xb + 24
  arwr 0, ARSEL_A, t0
  set_cfg0 PMP_NAPOT | PMP_R, PMP_NAPOT | PMP_R, PMP_NAPOT | PMP_R | PMP_W
  to_user u10
u10:
  ok 43, dld t1, t2, 0, 1
  check_eq t1, 0x2468ace6, 44
  check_eq t2, 0x76543216, 45
  to_machine
  OD_PASS

  PMP_HANDLER

  .section .idata, "aw", @progbits
  .balign 16
tor_top:
  .word 0

  .data
  .balign 256
xb:
  .set k, 0
  .rept 64
  .word 0x2468ace0 + k
  .set k, k + 1
  .endr

  .section .ydata, "aw", @progbits
  .balign 256
yb:
  .set k, 0
  .rept 64
  .word 0x76543210 + k
  .set k, k + 1
  .endr
