/* fir_circ_axi: the circular 64-tap Q15 FIR of loop_fir_circ (256 outputs; kernel, data
   generator and plain RV32IM reference shared with loop_fir_circ through fir_circ_kernel.inc)
   while the AXI master agent streams 64-bit INCR bursts of 16 beats through the AXI slave port
   into Y DTCM, where the coefficients live (od_test_fir_axi, the class of fir_axi; the
   requirements' target: at least 0.5 beats per cycle, the core slowed by at most 10 %). The
   delay line's halfword-aligned dual loads hold both X DTCM banks; the traffic competes for the
   Y banks the coefficient reads use.
   The reference outputs are computed once (circ_ref, before the runs); every run's outputs are
   checked against them by their checksum. Runs, each announced to the test bench through
   mscratch (od_axi_mbox), as in fir_axi:
     warm-up   the filter without traffic (not measured)
     window 1  the filter, no traffic: C1
     window 2  the filter, write bursts streaming into the reserved Y region (START 1)
     window 3  the filter, read bursts streaming over the coefficients (START 2)
     window 4  the filter, writes and reads together (START 3)
   Ck is the core's cycle count of the output loop (run_circ's t3: mcycle around the filter).
   Figures (slowdowns in hundredths of a percent, 10000 * (Ck - C1) / C1, signed):
     #0..#2  slowdown in windows 2, 3, 4
     #3..#5  (test bench, FIGURES) beats per cycle x 1000 through the slave port in windows
             2, 3, 4 (handshakes on W and R into Y DTCM, counted by the monitor)
     #6..#9  cycles C1..C4 (informative) */
#include "od_test.h"

/* 32-bit encodings only: the fetch-line layout of the kernel is that of loop_fir_circ */
  .option norvc

/* 256-byte aligned coefficients: the address is handed to the test bench in 256-byte units */
#define FIR_COEF_ALIGN 256
#include "fir_circ_kernel.inc"

#include "fir_axi_mbox.inc"

/* the 64-tap filter over 256 outputs, cycles to reg, the outputs' checksum against the
   reference's (s11; fail code 1 + k) */
.macro fir k, reg
  tb_cmd TB_BEGIN, \k
  li s0, 9
  li s1, CIRC_OUT
  jal ra, run_circ
  tb_cmd TB_END, \k
  mv \reg, t3
  la t0, yout
  li t1, CIRC_OUT
  li t2, 0
97:
  lh t3, 0(t0)
  add t2, t2, t3
  addi t0, t0, 2
  addi t1, t1, -1
  bnez t1, 97b
  beq t2, s11, 96f
  OD_FAIL(1 + \k)
96:
.endm

/* figure: 10000 * (c - c0) / c0 */
.macro slowdown c, c0
  sub t0, \c, \c0
  li t1, 10000
  mul t0, t0, t1
  div t0, t0, \c0
  OD_RESULT t0
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  jal ra, circ_init
  /* the reference: one run of the filter, compared output by output; then its checksum */
  li s0, 9
  li s1, CIRC_OUT
  jal ra, run_circ
  jal ra, circ_ref
  beqz a0, 1f
  OD_FAIL(10)
1:
  mv s11, a1
  tb_region axi_buf, 2048
  /* the coefficients, for the read bursts (the agent only reads them) */
  la t6, coef
  ori t6, t6, TB_MODBASE
  csrw mscratch, t6
  /* warm-up: branch predictor and loop state as in the measured runs */
  fir 0, s2
  delay 200
  fir 1, s2
  tb_cmd TB_START, 1
  delay 200
  fir 2, s3
  tb_cmd TB_STOP, 1
  delay 400
  tb_cmd TB_START, 2
  delay 200
  fir 3, s4
  tb_cmd TB_STOP, 2
  delay 400
  tb_cmd TB_START, 3
  delay 200
  fir 4, s5
  tb_cmd TB_STOP, 3
  delay 400
  slowdown s3, s2
  slowdown s4, s2
  slowdown s5, s2
  tb_cmd TB_FIGURES
  OD_RESULT s2
  OD_RESULT s3
  OD_RESULT s4
  OD_RESULT s5
  OD_PASS

  .section .ydata, "aw", @progbits
  /* reserved for the AXI master agent: the program never accesses it */
  .balign 2048
axi_buf:
  .space 2048
