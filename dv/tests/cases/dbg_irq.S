/* dbg_irq: halt and step inside interrupt handlers with the shadow stack in use (doc/debug.rst,
   Run control: interrupts are not taken while a halt is requested, while halted and during a
   step; doc/trap.rst, Interrupt entry and return). Edge sources 1, 2 and 3 with priorities 3, 5
   and 7. The main program waits in a hardware loop; source 1 (software trigger) enters h1,
   which triggers source 2: h2 nests (two shadow-stack entries). h2 asks the debugger to halt
   it (WAIT 20); the debug sequence (od_test_dbg_irq) pulses the pin of source 3 while the core
   is halted, waits, steps through h2's wait loop with the request pending (no entry may be
   taken while halted or during a step), then resumes: source 3 must be taken at once (the entry
   latency is measured against the bound of doc/trap.rst by the interrupt monitor; in sensor-hub
   the two-entry shadow stack is full, so the overflow trap and the spill come first). h3 asks
   for a halt again (WAIT 30); the sequence reads the shadow-stack window and steps to the end
   of h3, its MRET included (the pop returns into h2's wait loop). The handlers then return in
   order (sensor-hub: through an underflow and a fill). The program checks the order of the
   entries, each handler's level, the main loop state and the empty stacks.
   Debug points: SYNC h3_mret (address), WAIT 20, WAIT 30.
   Failure codes: 1 main loop ran out, 2 entry count, 3..5 entry order, 6 h3 level, 7 stacks
   not empty, 8 odlevel not 0, 9 main loop count register, 10 unexpected interrupt. */
#include "od_irq.h"
#include "od_dbg_test.h"

#define ST_COUNT 0
#define ST_LOG   4
#define ST_DONE1 32
#define ST_DONE2 36
#define ST_DONE3 40
#define ST_LVL3  44

.macro dbg_sync_addr lab
  la t6, \lab
  slli t6, t6, 8
  li t5, (0xA << 28) | DBGC_SYNC
  or t6, t6, t5
  csrw mscratch, t6
.endm

/* state.log[count++] = id; uses t1, t2, t3 */
.macro log_entry id
  la t1, state
  lw t2, ST_COUNT(t1)
  addi t3, t2, 1
  sw t3, ST_COUNT(t1)
  slli t2, t2, 2
  add t2, t2, t1
  li t3, \id
  sw t3, ST_LOG(t2)
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_LOOP_INIT
  OD_TRAP_INIT od_ss_trap_vector
  dbg_sync_addr h3_mret
  vtab_set vtab, 1, h1
  vtab_set vtab, 2, h2
  vtab_set vtab, 3, h3
  irq_src 1, 3, OD_IRQ_CTRL_EDGE
  irq_src 2, 5, OD_IRQ_CTRL_EDGE
  irq_src 3, 7, OD_IRQ_CTRL_EDGE
  vtab_use vtab
  irq_on OD_MIE_MEIE
  irq_pend 1
  la s1, state
  li s2, 0
  lpsetupi 1, 20000, m_end
  addi s2, s2, 1
  lw t0, ST_DONE1(s1)
  bnez t0, m_exit
m_end:
  OD_FAIL(1)
m_exit:
  csrr t0, CSR_LP1COUNT
  beqz t0, fail9
  csrw CSR_LP1COUNT, zero
  irq_off
  lw t0, ST_COUNT(s1)
  check_eq t0, 3, 2
  lw t0, ST_LOG(s1)
  check_eq t0, 1, 3
  lw t0, ST_LOG + 4(s1)
  check_eq t0, 2, 4
  lw t0, ST_LOG + 8(s1)
  check_eq t0, 3, 5
  lw t0, ST_LVL3(s1)
  check_eq t0, 7, 6
  csrr t0, CSR_ODSSCTL
  li t1, 0xFF0F
  and t0, t0, t1
  check_eq t0, 0, 7
  csrr t0, CSR_ODLEVEL
  check_eq t0, 0, 8
  OD_PASS
fail9:
  OD_FAIL(9)

  .balign 8
h1:
  hsave
  log_entry 1
  irq_pend 2
1:
  lw t2, ST_DONE2(t1)
  beqz t2, 1b
  li t2, 1
  sw t2, ST_DONE1(t1)
  hrestore
  mret

  .balign 8
h2:
  hsave
  log_entry 2
  dbg_wait 20
  la t1, state
1:
  lw t2, ST_DONE3(t1)
  beqz t2, 1b
  li t2, 1
  sw t2, ST_DONE2(t1)
  hrestore
  mret

  .balign 8
h3:
  hsave
  log_entry 3
  csrr t2, CSR_ODLEVEL
  sw t2, ST_LVL3(t1)
  dbg_wait 30
  li t2, 1
  la t1, state
  sw t2, ST_DONE3(t1)
  hrestore
h3_mret:
  mret

h_bad:
  OD_FAIL(10)

  IRQ_VTAB vtab, h_bad

  .data
  .balign 16
state:
  .space 48
