/* ecc_fir: the 64-tap Q15 FIR of loop_fir (fir_kernel.inc: the same machine code and data)
   with corrected errors in its coefficients and samples (doc/tcm.rst, ECC: a corrected read
   costs no cycle; Cost: 0 cycles for every requester). The filter runs three times over all 256
   outputs: A and B error free, then C after single-bit errors were injected (ECCINJ, each word
   read and stored back with the injection armed) into coefficient words 0..7 (Y DTCM, both
   banks) and sample words 0..5 of xs0 and of xs1 (X DTCM, both banks). Every run's checksum is
   that of loop_fir (0x00015111).
     result #0 = cycles(C) - cycles(B): the specification's figure is 0;
     result #1 = cycles(B) - cycles(A): run-to-run difference without errors (informative);
     result #2 = ECCCNT[1], result #3 = ECCCNT[2] after C (informative; the program checks at
                 least 12 and 8 corrected, no uncorrectable);
     result #4 = 100 * cycles(C) / (256 * 64), rounded up: the whole filter per tap with the
                 errors (npu-control limit 65, as loop_fir). */
#include "ecc_bufs.inc"

  .option norvc

/* word k of sym (TCM t, bank k & 1) read and stored back with a single-bit error */
.macro inj_word sym, k, t, bit
  la t3, \sym
  inj \t, ((\k) & 1), 0, (1 << (\bit))
  lw t1, (4 * (\k))(t3)
  sw t1, (4 * (\k))(t3)
  fence
.endm

.macro checksum code
  la t0, yout
  li t1, 256
  li t2, 0
71:
  lh t3, 0(t0)
  add t2, t2, t3
  addi t0, t0, 2
  addi t1, t1, -1
  bnez t1, 71b
  check_eq t2, 0x00015111, \code
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  li s0, 4
  li s1, 256 / 2
  jal ra, run_fir
  csrr t0, mcycle
  mv s2, t3
  checksum 1
  li s0, 4
  li s1, 256 / 2
  jal ra, run_fir
  mv s3, t3
  checksum 2
  .set k, 0
  .rept 8
  inj_word coef, k, 2, (k + 3)
  .set k, k + 1
  .endr
  .set k, 0
  .rept 6
  inj_word xs0, k, 1, (2 * k + 1)
  inj_word xs1, k, 1, (2 * k + 16)
  .set k, k + 1
  .endr
  clr_all
  li s0, 4
  li s1, 256 / 2
  jal ra, run_fir
  mv s4, t3
  checksum 3
  sub t0, s4, s3
  OD_RESULT t0
  sub t0, s3, s2
  OD_RESULT t0
  preg_rd s5, OD_ECCCNT(1)
  OD_RESULT s5
  preg_rd s6, OD_ECCCNT(2)
  OD_RESULT s6
  li t1, 100
  mul t0, s4, t1
  li t1, 256 * 64
  add t0, t0, t1
  addi t0, t0, -1
  divu t0, t0, t1
  OD_RESULT t0
  srli t0, s5, 16
  check_eq t0, 0, 4
  srli t0, s6, 16
  check_eq t0, 0, 5
  sltiu t0, s5, 12
  check_eq t0, 0, 6
  sltiu t0, s6, 8
  check_eq t0, 0, 7
  OD_PASS

#include "fir_kernel.inc"
