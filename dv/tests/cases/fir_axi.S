/* fir_axi: the 64-tap Q15 FIR of loop_fir (256 outputs; kernel, data and checksum shared with
   loop_fir through fir_kernel.inc) while the AXI master agent streams 64-bit INCR
   bursts of 16 beats through the AXI slave port into Y DTCM (od_test_fir_axi; the
   requirements' target: at least 0.5 beats per cycle, the core slowed by at most 10 %).
   Y DTCM holds the coefficients the FIR reads (one Y word per dual load) and its outputs.
   Runs, each announced to the test bench through mscratch (od_axi_mbox):
     warm-up   the filter without traffic (not measured)
     window 1  the filter, no traffic: C1
     window 2  the filter, write bursts streaming into the reserved Y region (START 1)
     window 3  the filter, read bursts streaming over the coefficients (START 2)
     window 4  the filter, writes and reads together (START 3)
   Every run's outputs are checked against the checksum of loop_fir. Ck is the core's cycle
   count of the output loop (run_fir's t3: mcycle around the filter).
   Figures (slowdowns in hundredths of a percent, 10000 * (Ck - C1) / C1, signed):
     #0..#2  slowdown in windows 2, 3, 4
     #3..#5  (test bench, FIGURES) beats per cycle x 1000 through the slave port in windows
             2, 3, 4 (handshakes on W and R into Y DTCM, counted by the monitor)
     #6..#9  cycles C1..C4 (informative) */
#include "od_test.h"

/* 32-bit encodings only: the fetch-line layout of the kernel is that of loop_fir */
  .option norvc

#include "fir_axi_mbox.inc"

/* the 64-tap filter over 256 outputs, cycles to reg, outputs checked (fail code 1 + k) */
.macro fir k, reg
  tb_cmd TB_BEGIN, \k
  li s0, 4
  li s1, 256 / 2
  jal ra, run_fir
  tb_cmd TB_END, \k
  mv \reg, t3
  la t0, yout
  li t1, 256
  li t2, 0
97:
  lh t3, 0(t0)
  add t2, t2, t3
  addi t0, t0, 2
  addi t1, t1, -1
  bnez t1, 97b
  check_eq t2, 0x00015111, (1 + \k)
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

/* 256-byte aligned coefficients: the address is handed to the test bench in 256-byte units */
#define FIR_COEF_ALIGN 256
#include "fir_kernel.inc"

  .section .ydata, "aw", @progbits
  /* reserved for the AXI master agent: the program never accesses it */
  .balign 2048
axi_buf:
  .space 2048
