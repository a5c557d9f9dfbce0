/* dsp_ld32_pmp: the PMP checks of 32-bit loads at halfword-aligned DTCM addresses (doc/isa.rst,
   32-bit loads in the DTCMs: each halfword is checked with the word that holds it, the word of
   the access address first; a denial is a load access fault with mtval = the access address,
   also when the denied halfword is the upper one). User mode, entries: 0 TOR code (R X),
   1 NA4 R at xp + 4 (W1), 2 NA4 R at xp + 8 (W2), 3 NA4 R at yp (V0); the words W0, W3 and V1
   around them are denied. LW, FLW, the address-register word load (linear, and modulo with the
   wrapped upper halfword in a denied word) and the dual load (X upper halfword denied, Y upper
   halfword denied, X reported first); in machine mode the same loads are performed. No
   destination or pointer is written by a denied load. Expected values worked by hand from the
   halfword patterns Xk = 0xA000 + k, Yk = 0xB000 + k. */
#include "od_test.h"
#include "od_pmp_test.h"
  .option norvc

.macro ok code, insn:vararg
  probe \insn
  expect_ok \code
.endm
.macro bad sym, code, insn:vararg
  probe \insn
  la t5, \sym
  expect_fault EXC_LOAD_ACCESS, t5, \code
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_FP_INIT
  OD_TRAP_INIT pmp_handler
  li s11, 0
  pmp_word t0, tor_top
  csrw pmpaddr0, t0
  pmp_word t0, xp, 4
  csrw pmpaddr1, t0
  pmp_word t0, xp, 8
  csrw pmpaddr2, t0
  pmp_word t0, yp
  csrw pmpaddr3, t0
  li t0, ((PMP_NA4 | PMP_R) << 24) | ((PMP_NA4 | PMP_R) << 16) | ((PMP_NA4 | PMP_R) << 8) | \
         PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  la a0, xp
  la a1, yp
  /* AR0: linear over xp; AR1: modulo buffer xp + 2 .. xp + 10 (halfwords X1..X4), at its last
     halfword, so the upper halfword wraps to xp + 2 in the denied W0; AR2, AR3: dual load */
  addi t0, a0, 8
  arwr 0, ARSEL_A, t0
  li t0, 2
  arwr 0, ARSEL_M, t0
  arwr 1, ARSEL_M, t0
  addi t0, a0, 8
  arwr 1, ARSEL_A, t0
  addi t0, a0, 2
  arwr 1, ARSEL_B, t0
  li t0, 8
  arwr 1, ARSEL_L, t0
  li t0, 4
  arwr 2, ARSEL_M, t0
  arwr 3, ARSEL_M, t0
  li s2, 0x5a5a5a5a
  mv s3, s2
  mv s4, s2
  to_user u1
u1:
  /* both halfwords in allowed words (W1, W2) */
  ok 1, lw s3, 6(a0)
  check_eq s3, 0xa004a003, 2
  /* lower halfword in the denied W0, upper in W1 */
  mv s3, s2
  bad xp + 2, 3, lw s3, 2(a0)
  bne s3, s2, fail_u
  /* lower halfword in W2, upper in the denied W3 */
  bad xp + 10, 4, lw s3, 10(a0)
  bne s3, s2, fail_u
  fli f5, 0x3f800000
  bad xp + 10, 5, flw f5, 10(a0)
  fmv.x.w t0, f5
  li t1, 0x3f800000
  bne t0, t1, fail_u
  /* address-register word loads: linear at xp + 8 (upper at xp + 10, W2: allowed), then the
     modulo register at the same address, whose upper halfword wraps to xp + 2 (W0: denied) */
  ok 6, arlw s3, 0, AM_POSTM
  check_eq s3, 0xa005a004, 7
  mv s3, s2
  bad xp + 8, 8, arlw s3, 1, AM_POSTM
  bne s3, s2, fail_u
  arrd t0, 1, ARSEL_A
  addi t1, a0, 8
  bne t0, t1, fail_u       /* no pointer update */
  /* dual load: X upper halfword denied (xp + 10), Y allowed */
  addi t0, a0, 10
  arwr 2, ARSEL_A, t0
  arwr 3, ARSEL_A, a1
  bad xp + 10, 9, dld s3, s4, 2, 3
  /* X allowed (xp + 6), Y upper halfword denied (yp + 2) */
  addi t0, a0, 6
  arwr 2, ARSEL_A, t0
  addi t0, a1, 2
  arwr 3, ARSEL_A, t0
  bad yp + 2, 10, dld s3, s4, 2, 3
  /* both denied: the X half is reported */
  addi t0, a0, 2
  arwr 2, ARSEL_A, t0
  bad xp + 2, 11, dld s3, s4, 2, 3
  bne s3, s2, fail_u
  bne s4, s2, fail_u
  arrd t0, 2, ARSEL_A
  addi t1, a0, 2
  bne t0, t1, fail_u
  /* X at xp + 6 and Y at yp: both allowed */
  addi t0, a0, 6
  arwr 2, ARSEL_A, t0
  arwr 3, ARSEL_A, a1
  ok 12, dld s3, s4, 2, 3
  check_eq s3, 0xa004a003, 13
  check_eq s4, 0xb001b000, 14
  to_machine
  /* machine mode: no locked entry, so every access is allowed */
  ok 20, lw s3, 2(a0)
  check_eq s3, 0xa002a001, 21
  ok 22, lw s3, 10(a0)
  check_eq s3, 0xa006a005, 23
  ok 24, arlw s3, 1, AM_POSTM       /* {X1, X4}: the wrap inside the access */
  check_eq s3, 0xa001a004, 25
  addi t0, a0, 10
  arwr 2, ARSEL_A, t0
  addi t0, a1, 2
  arwr 3, ARSEL_A, t0
  ok 26, dld s3, s4, 2, 3
  check_eq s3, 0xa006a005, 27
  check_eq s4, 0xb002b001, 28
  OD_PASS
fail_u:
  pmp_fail 99

  PMP_HANDLER
  .balign 8
tor_top:

  .data
  .balign 16
xp:                          /* W0 .. W3 */
  .half 0xa000, 0xa001, 0xa002, 0xa003, 0xa004, 0xa005, 0xa006, 0xa007

  .section .ydata, "aw", @progbits
  .balign 8
yp:                          /* V0, V1 */
  .half 0xb000, 0xb001, 0xb002, 0xb003
