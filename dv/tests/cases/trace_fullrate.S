/* trace_fullrate: the lossless target of doc/trace.rst (Throughput and figures) at the page's
   full rate: two records retire every cycle, trace into the RAM (circular), sync period 256, no
   RAM read while tracing. Two streams, each a hardware-loop body (the back edge costs no cycle,
   doc/isa.rst, Loop semantics) of independent pairs in 32-bit encodings, every fetch line one
   pair:
     A  32 pairs (BNE, ADDI) per pass: one outcome bit per cycle (the BNE never branches);
     B  four blocks of two pairs (ADDI, ADDI), (ADDI, JALR) visited out of order, then a pair of
        ADDIs at the body's end: an indirect jump every second cycle (the page's example).
   Both stay below the page's averages at two records per cycle (A: a 5-byte BMAP every 32
   cycles; B: four 2- or 3-byte ITGTs every 9 cycles), so no packet may be lost: the program
   checks TRLOST and TRSTAT.OVF, and the test bench reads the RAM over the APB at the end and
   compares the decoded trace (+trc_sw +trc_readback=apb +trc_ovf=forbid).
   Retire rate: each stream runs in one subroutine, called three times from one loop with
   N1, N1 and N2 passes; the first call sets the predictor state, which is then the same at the
   start of the second and third. mcycle and minstret are read around the loop inside the
   subroutine, and the difference between the third and the second call gives the rate of the
   extra N2 - N1 passes without the measurement's fixed cost (as perf_dual_issue):
     #0 stream A, #1 stream B: 100 x instructions / cycles; the page's full rate is 200.
   Static prediction (odcfg[0]) makes the BTB alone predict the four JALRs of B: in sensor-hub
   (8 entries, direct mapped on the line address) their lines, the second of each 16-byte
   block, fall on four different entries (doc/fetch.rst, BTB; Cycle diagrams: no fetch cycle
   is lost at a predicted-taken transfer to the first halfword of a line).
   End: every trap goes to a loop that the program never leaves (mtvec), so the ECALL of
   od_finish after the end of the test parks the core there for the test bench's debug halt
   and the trace stays off during the read-back. */
#include "od_test.h"
#include "od_trace_test.h"

#define FR_N1     8
#define FR_N2     32
#define FR_RUNS   3

  .option norvc
  .text
  .globl main
main:
  OD_LOOP_INIT
  OD_TRAP_INIT fr_park
  csrwi CSR_ODCFG, 1
  li s1, 0
  li s2, 0
  li s3, 0
  li s0, TRC_REGS
  li t0, 256
  sw t0, TRSYNC(s0)
  li t0, TRC_EN | TRC_PRIVM | TRC_PRIVU
  sw t0, TRCTRL(s0)

  /* stream A: s7/s8 cycles/instructions of the second call, s9/s10 of the third */
  la s6, fr_counts
  li s4, FR_RUNS
fr_loop_a:
  lw a0, 0(s6)
  call fr_run_a
  mv s7, s9
  mv s8, s10
  mv s9, a0
  mv s10, a1
  addi s6, s6, 4
  addi s4, s4, -1
  bnez s4, fr_loop_a
  sub t1, s10, s8
  sub t2, s9, s7
  li t3, 100
  mul t1, t1, t3
  divu s11, t1, t2
  la s5, fr_b0
  la s6, fr_counts
  li s4, FR_RUNS
fr_loop_b:
  lw a0, 0(s6)
  call fr_run_b
  mv s7, s9
  mv s8, s10
  mv s9, a0
  mv s10, a1
  addi s6, s6, 4
  addi s4, s4, -1
  bnez s4, fr_loop_b
  trc_stop
  csrwi CSR_ODCFG, 0
  li s0, TRC_REGS
  lw t1, TRLOST(s0)
  check_eq t1, 0, 2
  lw t1, TRSTAT(s0)
  andi t1, t1, TRST_OVF
  check_eq t1, 0, 3
  OD_RESULT s11
  sub t1, s10, s8
  sub t2, s9, s7
  li t3, 100
  mul t1, t1, t3
  divu t1, t1, t2
  OD_RESULT t1
  /* A: 32 per pass; B: 5, 5 and 4 per pass; 2 * N1 + N2 passes each */
  li t1, (2 * FR_N1 + FR_N2) * (32 + 5)
  bne s1, t1, fr_fail_count
  li t1, (2 * FR_N1 + FR_N2) * 5
  bne s2, t1, fr_fail_count
  li t1, (2 * FR_N1 + FR_N2) * 4
  bne s3, t1, fr_fail_count
  OD_PASS
fr_fail_taken:
  OD_FAIL(4)
fr_fail_count:
  OD_FAIL(5)

/* a0 passes of stream A; returns a0 = cycles, a1 = instructions retired around the loop */
  .balign 8
fr_run_a:
  csrr t2, minstret
  csrr t3, mcycle
  nop
  lpsetup 0, a0, fr_a_end
  .rept 32
  bne zero, zero, fr_fail_taken
  addi s1, s1, 1
  .endr
fr_a_end:
  csrr t4, mcycle
  csrr t5, minstret
  sub a0, t4, t3
  sub a1, t5, t2
  ret

/* a0 passes of stream B (s5 = fr_b0); returns as fr_run_a. Blocks in the order b0, b2, b1, b3,
   then the end pair. */
  .balign 8
fr_run_b:
  csrr t2, minstret
  csrr t3, mcycle
  nop
  lpsetup 0, a0, fr_b_end
fr_b0:
  addi s1, s1, 1
  addi s2, s2, 1
  addi s3, s3, 1
  jalr zero, 32(s5)
fr_b1:
  addi s1, s1, 1
  addi s2, s2, 1
  addi s3, s3, 1
  jalr zero, 48(s5)
fr_b2:
  addi s1, s1, 1
  addi s2, s2, 1
  addi s3, s3, 1
  jalr zero, 16(s5)
fr_b3:
  addi s1, s1, 1
  addi s2, s2, 1
  addi s3, s3, 1
  jalr zero, 64(s5)
fr_b4:
  addi s1, s1, 1
  addi s2, s2, 1
fr_b_end:
  csrr t4, mcycle
  csrr t5, minstret
  sub a0, t4, t3
  sub a1, t5, t2
  ret

/* every trap (the ECALL of od_finish after the end of the test): parked until the test bench
   halts the core */
  .balign 4
fr_park:
  j fr_park

  .data
  .balign 4
fr_counts:
  .word FR_N1, FR_N1, FR_N2
