/* lb_irq_lock: an interrupt taken during the locking pass of a loop locks none of the handler's
   lines (doc/hwloop.rst, Interrupts, exceptions, debug: the vector redirect disarms the fetch
   side, and while it is disarmed the loop buffer sees lock mode 0; doc/loop_buffer.rst, Lock
   mode: a line is locked only if an instruction of it commits in lock mode; doc/debug.rst,
   loop-buffer inspection). Run by od_test_dbg_lb_irq_lock (+dbg_seq=lb_irq_lock), which
   reads the buffer through the debug port after each attempt.
   Six attempts k = 0..5, each with its own routine run_k:
     [J over the next word]
     line A_k: [word 0: hent_k, the handler's first instruction (J hbody)]
               [word 1: LW from AXI space (the slave answers after 40 cycles), then return]
   The handler's first instruction shares its line with the load. Each attempt first runs its
   routine once (the branch predictor learns the J and the return), points the vector of SRC at
   hent_k, invalidates the buffer, turns lock mode on, runs one pass of a while-loop that asks
   the interrupt agent for a pulse on the pin of edge source SRC 6 + 6 k cycles later and calls
   run_k, and turns lock mode off. The interrupt is taken during that pass; in the attempts
   where it is taken while the load waits in the pipeline for its answer, the load is an old
   instruction that commits during the entry's drain, after the vector redirect: the buffer
   then sees lock mode 0, and line A_k must stay unlocked. At WAIT k + 1 the sequence halts
   the core and reads every line.
   Debug points: SYNC 100 (before the first attempt), WAIT 1..6 (after each attempt).
   Failure codes: 1 an attempt did not enter the handler exactly once; 2 a load returned the
   wrong value; 3 an interrupt entered through another vector entry. */
#include "od_irq.h"
#include "od_dbg_test.h"

  .option norvc

#define SRC      3
#define PRIO     4
#define AXI_DATA 0x80001000
#define NATT     6

/* the routine of attempt k */
.macro att_code k
  .balign 8
run\k:
  j ld\k
  .balign 8
hent\k:
  j hbody
ld\k:
  lw t3, 0(s8)
  addi s0, s0, 1
  ret
.endm

/* attempt k: warm-up pass, locking pass with the interrupt (a pulse on the pin of SRC
   6 + 6 k cycles after the command), WAIT k + 1 */
.macro attempt k
  jal ra, run\k
  vtab_set vtab, SRC, hent\k
  fence
  mv t4, s2
  lbctl LB_INVAL
  lbctl LB_LOCK_ON
  li s1, 1
  .balign 8
1:
  irq_pulse SRC, 6 + 6 * \k
  jal ra, run\k
  addi s1, s1, -1
  bnez s1, 1b
  lbctl LB_LOCK_OFF
  sub t4, s2, t4
  check_eq t4, 1, 1
  check_eq t3, 0x13572468, 2
  dbg_wait (\k + 1)
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  li s0, 0
  li s2, 0
  li s8, AXI_DATA
  li t0, 0x13572468
  sw t0, 0(s8)
  fence
  vtab_use vtab
  irq_src SRC, PRIO, OD_IRQ_CTRL_EDGE
  irq_on OD_MIE_MEIE
  dbg_expect NATT
  dbg_sync 100
  attempt 0
  attempt 1
  attempt 2
  attempt 3
  attempt 4
  attempt 5
  irq_off
  dbg_tail
  OD_PASS

  att_code 0
  att_code 1
  att_code 2
  att_code 3
  att_code 4
  att_code 5

/* the handler body: counts the entries (s2) */
  .balign 8
hbody:
  addi s2, s2, 1
  mret

h_unexpected:
  OD_FAIL(3)

  IRQ_VTAB vtab, h_unexpected
