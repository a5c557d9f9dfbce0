/* ic_refill_err: a refill beat with an error response (doc/icache.rst, Refill errors): its
   fetch line is a fault line, the other fetch lines of the burst are answered normally, the line
   is not allocated, and an instruction from the fault line takes a precise instruction access
   fault at commit (mcause 1, mtval the faulting halfword, mepc the instruction). Run with
   +test=ic +ic_lat=L +ic_beat_err=80100010:8: the beat of fetch line 2 of the line A at
   IC_CODE answers SLVERR. The line holds:
     A + 0   addi a0, a0, 5; ret                     (fetch line 0)
     A + 8   addi a0, a0, 1; c.nop; addi a0, a0, 9   (the last one straddles into line 2)
     A + 16  addi a0, a0, 7; ret                     (fetch line 2, the error beat)
   and a clean copy of the same line at B (another set), called as a hit first. Checks and
   figures:
     * calls of A + 0 (the error beat is fetched with the burst, nothing from it commits): no
       trap, a0 += 5 each (program);
     #0  A + 0 after a call of A + 0 - A + 0 with the cache disabled: 2 (the line was not
         allocated: a miss against an uncached read, ic_common.inc, Figures)
     * a call of A + 16: instruction access fault, mtval and mepc A + 16 (program);
     * a call of A + 8: addi commits, the straddling instruction faults with mepc A + 14 and
       mtval A + 16 (program);
     #1  traps taken: 2 */
#include "ic_common.inc"

#define CODE_A IC_CODE
#define CODE_B (IC_CODE + 0x400)
#define CTL_ON (IC_CTL_EN | IC_CTL_PCHK | IC_CTL_ALLOC(3))

  .text
  .globl main
main:
  la t0, trap_h
  csrw mtvec, t0
  la s9, trec
  ic_copy CODE_A, r_line, r_line_end
  ic_copy CODE_B, r_line, r_line_end
  li s0, CODE_A
  li s7, CODE_B
  ic_ctl IC_CTL_PCHK | IC_CTL_ALLOC(3)
  li a0, 0
  IC_RUN 0, s0, s2, s1
  check_eq a0, 15, 2
  ic_ctl CTL_ON
  li a0, 0
  IC_RUN 0, s7, s2, s8
  check_eq a0, 15, 15
  li a0, 0
  IC_RUN 0, s0, s2, s3
  check_eq a0, 15, 3
  lw t0, 0(s9)
  check_eq t0, 0, 4
  IC_DIFF a2, s3, s1
  OD_RESULT a2
  /* into the fault line */
  li a0, 0
  li t2, CODE_A + 16
  jalr ra, 0(t2)
  check_eq a0, 0, 5
  lw t0, 0(s9)
  check_eq t0, 1, 6
  lw t0, 4(s9)
  check_eq t0, 1, 7
  lw t0, 8(s9)
  check_eq t0, CODE_A + 16, 8
  lw t0, 12(s9)
  check_eq t0, CODE_A + 16, 9
  /* a 32-bit instruction whose second half is in the fault line */
  li a0, 0
  li t2, CODE_A + 8
  jalr ra, 0(t2)
  check_eq a0, 1, 10
  lw t0, 0(s9)
  check_eq t0, 2, 11
  lw t0, 4(s9)
  check_eq t0, 1, 12
  lw t0, 8(s9)
  check_eq t0, CODE_A + 16, 13
  lw t0, 12(s9)
  check_eq t0, CODE_A + 14, 14
  lw a2, 0(s9)
  OD_RESULT a2
  OD_PASS

  /* trap handler: count, mcause, mtval, mepc; back to the caller (ra) */
  .balign 4
trap_h:
  lw t4, 0(s9)
  addi t4, t4, 1
  sw t4, 0(s9)
  csrr t4, mcause
  sw t4, 4(s9)
  csrr t4, mtval
  sw t4, 8(s9)
  csrr t4, mepc
  sw t4, 12(s9)
  csrw mepc, ra
  mret

  .option push
  .option norvc
  .balign 32
r_line:
  addi a0, a0, 5
  ret
  .balign 8
  addi a0, a0, 1
  .2byte 0x0001
  addi a0, a0, 9
  addi a0, a0, 7
  ret
  .balign 32
r_line_end:
  .option pop

  IC_ROUTINES

  .data
  .balign 4
trec:
  .space 16
