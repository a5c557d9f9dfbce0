/*
 * ecc_v_itcm: SECDED ECC of the ITCM on the fetch path (doc/tcm.rst, ECC: fetch), errors
 * injected through ECCINJ into code the program writes to an ITCM buffer (.idata), then runs.
 * 1. A single error (data bit 7, syndrome 0x19) in half 0 of a line of bank 0: the instruction
 *    executes right; ECCCNT[0] counts at least one corrected word and no uncorrectable one;
 *    ECCREC = valid, TCM 0, bank 0, half 0, requester fetch, syndrome 0x19.
 * 2. A double error (bits 0 and 1) in half 0 of a line of bank 1: the instruction takes an
 *    instruction access fault (mcause 1, mtval and mepc its PC); ECCCNT[0] counts at least one
 *    uncorrectable word; the record (holding the corrected error) is replaced by it.
 * 3. A double error in half 1 of a line whose half 0 returns (wrong path: fetched, never
 *    executed): no trap.
 * Fetch counts depend on refetches, so the counters are checked as at least one.
 */
#include "od_irq.h"

#define INJ_ARM     1
#define INJ_TCM(t)  ((t) << 1)
#define INJ_BANK(b) ((b) << 3)
#define INJ_HALF(h) ((h) << 4)
#define I_RET       0x00008067
#define I_LI_A0     0x12300513  /* addi a0, zero, 0x123 */
#define I_NOP       0x00000013

.macro inj b, h, lo
  fence
  preg_wr OD_ECCINJLO, \lo
  preg_wr OD_ECCINJHI, 0
  preg_wr OD_ECCINJ, (INJ_ARM | INJ_TCM(0) | INJ_BANK(\b) | INJ_HALF(\h))
.endm

  .text
  .globl main
main:
  OD_TRAP_INIT h_if
  preg_wr OD_ECCSTAT, 3
  preg_wr OD_ECCREC, 1
  preg_wr OD_ECCCNT(0), 0
  la s1, ibuf
  /* 1: single error, bank 0, half 0 */
  li t0, I_RET
  sw t0, 4(s1)
  inj 0, 0, (1 << 7)
  li t0, I_LI_A0
  sw t0, 0(s1)
  fence
  fence.i
  li a0, 0
  jalr ra, 0(s1)
  check_eq a0, 0x123, 1
  preg_rd t0, OD_ECCCNT(0)
  srli t1, t0, 16
  check_eq t1, 0, 2
  beqz t0, fail3
  preg_rd t0, OD_ECCREC
  check_eq t0, (1 | (1 << 8) | (0x19 << 16)), 4
  /* 2: double error, bank 1, half 0: instruction access fault */
  li t0, I_RET
  sw t0, 12(s1)
  inj 1, 0, 3
  li t0, I_LI_A0
  sw t0, 8(s1)
  fence
  fence.i
  li a0, 0
  addi s2, s1, 8
  jalr ra, 0(s2)
  la t0, ntrap
  lw t1, 0(t0)
  check_eq t1, 1, 5
  check_eq a0, 0, 6
  preg_rd t0, OD_ECCCNT(0)
  srli t1, t0, 16
  beqz t1, fail7
  /* the corrected record replaced once by the uncorrectable fetch: bank 1, syndrome 0x0C */
  preg_rd t0, OD_ECCREC
  check_eq t0, (1 | 2 | (1 << 4) | (1 << 8) | (0x0C << 16)), 8
  /* 3: wrong path: double error in half 1 behind a return */
  li t0, I_NOP
  sw t0, 20(s1)
  inj 0, 1, 0xC
  li t0, I_RET
  sw t0, 16(s1)
  fence
  fence.i
  addi s2, s1, 16
  jalr ra, 0(s2)
  la t0, ntrap
  lw t1, 0(t0)
  check_eq t1, 1, 9
  OD_PASS
fail3:
  OD_FAIL(3)
fail7:
  OD_FAIL(7)

  /* the instruction access fault of step 2: mepc = mtval = s2; return to ra */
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

  .section .idata, "aw", @progbits
  .balign 16
ibuf:
  .space 32

  .data
ntrap:
  .word 0
