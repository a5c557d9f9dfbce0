/* loop_lb: the loop buffer (doc/loop_buffer.rst) seen through the event counters
   mhpmcounter3 (ITCM line reads) and mhpmcounter4 (loop-buffer hits) of doc/registers.rst.
   32-bit instructions only, so the line layout is exactly the source's.
   Part 1, a hardware-loop body that fits: a body of four lines (eight instructions, the first
   on a line boundary) run with count 2 and with count 66, each time after invalidating the
   buffer. From the second pass on every line of the body must come from the buffer, so the
   difference of the two runs is 0 ITCM reads and 4 x 64 = 256 hits.
     result #0 = ITCM reads(66) - ITCM reads(2)      (expected 0)
     result #1 = hits(66) - hits(2)                  (expected 256)
   Part 2, lock mode for a while-loop (a backward branch, no hardware loop): each pass calls a
   straight-line routine of 64 lines, more than the buffer holds, so without locking the
   while-loop's own lines are evicted every pass. Invalidate, lock mode on, one pass that calls
   a bare return instead (so the while-loop's lines are allocated locked, the routine's are
   not), lock mode off, then 8 and 16 passes; the same after unlock and invalidate.
     result #2 = ITCM reads of 8 passes, locked: the routine's 64 lines a pass at most, the
                 while-loop's lines come from the buffer (<= 512)
     result #3 = ITCM reads of 8 passes, unlocked: the routine and the while-loop's two lines,
                 which the routine evicts (8 x 66 = 528 when every pass is alike; the limit
                 is >= 520, which still needs both lines read again in most passes)
   Part 3, unlock and invalidate through odlbctl and LBCTL: the lock bit reads back; after
   unlock all, the while-loop behaves as unlocked again; after invalidate all the hardware-loop
   body is read again in its first pass.
     result #4 = ITCM reads of 8 passes after unlock all (>= 520)
     result #5 = ITCM reads(66) after invalidate, minus ITCM reads(66) without it: at least the
                 body's four lines on npu-control; on sensor-hub (8 lines) the code around the
                 loop evicts the body between the calls anyway, so it is informative there.
   Part 4, FENCE.I: a loop body run twice (so its lines are in the buffer) is rewritten by a
   store, FENCE.I, and run again: it must execute the new instruction (FENCE.I invalidates the
   buffer).
   The program itself checks the lock bit reads, that the locked while-loop reads fewer lines
   than the unlocked one, and the sums of part 4. */
#include "od_test.h"

  .option norvc

/* ITCM reads of 8 passes of the while-loop with the routine at s10 = chunk: a run of 16
   passes minus a run of 8, each after a run of 2 passes so that both start from the same
   state; stored as a result and left in t0 */
.macro measure
  la s10, chunk
  li s1, 2
  jal ra, while_loop
  li s1, 8
  jal ra, while_loop
  mv s2, t3
  li s1, 2
  jal ra, while_loop
  li s1, 16
  jal ra, while_loop
  sub t0, t3, s2
  OD_RESULT t0
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT

  /* ---- part 1 ---- (a first call warms the branch predictor for the calls and returns) */
  li a0, 2
  jal ra, hwl_body
  lbctl LB_INVAL
  li a0, 2
  jal ra, hwl_body
  mv s2, t3
  mv s3, t4
  lbctl LB_INVAL
  li a0, 66
  jal ra, hwl_body
  mv s4, t3
  mv s5, t4
  sub t0, s4, s2
  OD_RESULT t0
  sub t0, s5, s3
  OD_RESULT t0
  /* the body ran: 8 instructions x passes, the adds sum to passes * 8 */
  check_eq a1, 66 * 8, 1

  /* ---- part 2 ---- */
  /* one pass with the bare return first: the locking pass must not fetch a wrong path (its
     lines would be locked as well) */
  la s10, short_ret
  li s1, 2
  jal ra, while_loop
  lbctl LB_INVAL
  lbctl LB_LOCK_ON
  csrr t0, CSR_ODLBCTL
  check_eq t0, 1, 2
  /* the locking pass calls a bare return, so only the while-loop's lines are locked */
  la s10, short_ret
  li s1, 1
  jal ra, while_loop
  la s10, chunk
  lbctl LB_LOCK_OFF
  csrr t0, CSR_ODLBCTL
  check_eq t0, 0, 3
  measure
  mv s6, t0
  /* unlocked: unlock all and invalidate through odlbctl (write 6, lock bit 0) */
  li t0, 6
  csrw CSR_ODLBCTL, t0
  csrr t0, CSR_ODLBCTL
  check_eq t0, 0, 4
  measure
  /* locked must be cheaper than unlocked */
  bgeu s6, t0, fail5

  /* ---- part 3 ---- */
  /* lock again through odlbctl, one pass, lock off (the lines stay locked) */
  la s10, short_ret
  li s1, 2
  jal ra, while_loop
  li t0, 3
  csrw CSR_ODLBCTL, t0
  csrr t0, CSR_ODLBCTL
  check_eq t0, 1, 6
  la s10, short_ret
  li s1, 1
  jal ra, while_loop
  la s10, chunk
  csrw CSR_ODLBCTL, zero
  /* unlock all (LBCTL): the while-loop is evicted again */
  lbctl LB_UNLOCK
  measure
  /* invalidate all: the hardware-loop body is read once more */
  li a0, 66
  jal ra, hwl_body
  li a0, 66
  jal ra, hwl_body
  mv s3, t3
  lbctl LB_INVAL
  li a0, 66
  jal ra, hwl_body
  sub t0, t3, s3
  OD_RESULT t0

  /* ---- part 4 ---- FENCE.I after a store into a buffered loop body */
  jal ra, smc_loop
  check_eq a1, 4, 7
  jal ra, smc_loop
  check_eq a1, 4, 8
  li t0, 0x00258593       /* addi a1, a1, 2 */
  la t1, smc_insn
  sw t0, 0(t1)
  fence.i
  jal ra, smc_loop
  check_eq a1, 8, 9
  OD_PASS

fail5:
  OD_FAIL(5)

/* hwl_body: loop 0 with count a0 over a four-line body; t3 = ITCM reads, t4 = buffer hits of
   the whole call; a1 = 8 x a0 */
  .balign 8
hwl_body:
  li a1, 0
  csrr t3, CSR_MHPMCOUNTER3
  csrr t4, CSR_MHPMCOUNTER3 + 1
  .balign 8
  nop
  lpsetup 0, a0, 1f
  addi a1, a1, 1
  addi a1, a1, 1
  addi a1, a1, 1
  addi a1, a1, 1
  addi a1, a1, 1
  addi a1, a1, 1
  addi a1, a1, 1
  addi a1, a1, 1
1:
  csrr t0, CSR_MHPMCOUNTER3
  csrr t1, CSR_MHPMCOUNTER3 + 1
  sub t3, t0, t3
  sub t4, t1, t4
  ret

/* while_loop: s1 passes of a backward-branch loop that calls the routine at s10; t3 = ITCM
   reads */
  .balign 8
while_loop:
  mv s11, ra
  csrr t3, CSR_MHPMCOUNTER3
  .balign 8
2:
  jalr ra, s10
  addi s1, s1, -1
  bnez s1, 2b
  nop
  csrr t0, CSR_MHPMCOUNTER3
  sub t3, t0, t3
  mv ra, s11
  ret

short_ret:
  ret

/* smc_loop: four passes of a loop whose first instruction part 4 rewrites; a1 = the sum */
  .balign 8
smc_loop:
  li a1, 0
  lpsetupi 0, 4, 1f
smc_insn:
  addi a1, a1, 1
  nop
1:
  ret

/* chunk: 64 lines of straight-line code ending in a return */
  .balign 8
chunk:
  .rept 127
  nop
  .endr
  ret
