/* dbg_irq_chain: a breakpoint and a watchpoint inside an interrupt handler, and a single step
   of the handler's MRET while a tail chain is pending (doc/debug.rst, Run control:
   breakpoints, watchpoints, step; interrupts are not taken during a step, so no tail chain
   starts at a stepped MRET; doc/trap.rst, tail chaining), with the debug sequence irq_chain
   (od_test_dbg_irq_chain). Edge sources 1 (priority 5) and 2 (priority 3). The main program
   announces the addresses h1_bp, h1_wp_next, h1_mret and wword (SYNC commands with the
   address as argument), waits at WAIT 1 (the sequence plants breakpoint 0 at h1_bp,
   breakpoint 1 at h1_mret and watchpoint 0 on stores to wword), then triggers source 1 and
   spins in a hardware loop. h1 triggers source 2 (lower priority: it stays pending), runs
   into the breakpoint at h1_bp, stores to wword (watchpoint halt with DPC h1_wp_next) and
   reaches its MRET (breakpoint halt): the sequence steps the MRET with source 2 pending, so
   that the step returns to the main loop, and resumes: source 2 is then taken from the main
   loop. WAIT 2 ends the test.
   Failure codes: 1 main loop ran out, 2 entry count, 3..4 entry order, 5 wword, 6 main loop
   count register, 7 unexpected interrupt. */
#include "od_irq.h"
#include "od_dbg_test.h"

#define ST_COUNT 0
#define ST_LOG   4
#define ST_DONE2 32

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
  dbg_sync_addr h1_bp
  dbg_sync_addr h1_wp_next
  dbg_sync_addr h1_mret
  dbg_sync_addr wword
  vtab_set vtab, 1, h1
  vtab_set vtab, 2, h2
  irq_src 1, 5, OD_IRQ_CTRL_EDGE
  irq_src 2, 3, OD_IRQ_CTRL_EDGE
  vtab_use vtab
  dbg_expect 6
  dbg_wait 1
  irq_on OD_MIE_MEIE
  irq_pend 1
  la s1, state
  li s2, 0
  lpsetupi 1, 20000, m_end
  addi s2, s2, 1
  lw t0, ST_DONE2(s1)
  bnez t0, m_exit
m_end:
  OD_FAIL(1)
m_exit:
  csrr t0, CSR_LP1COUNT
  beqz t0, fail6
  csrw CSR_LP1COUNT, zero
  irq_off
  lw t0, ST_COUNT(s1)
  check_eq t0, 2, 2
  lw t0, ST_LOG(s1)
  check_eq t0, 1, 3
  lw t0, ST_LOG + 4(s1)
  check_eq t0, 2, 4
  la t0, wword
  lw t0, 0(t0)
  li t1, 0x5A5A
  bne t0, t1, fail5
  dbg_wait 2
  dbg_tail
  OD_PASS
fail5:
  OD_FAIL(5)
fail6:
  OD_FAIL(6)

  .balign 8
h1:
  hsave
  log_entry 1
  irq_pend 2
  la t1, wword
  li t2, 0x5A5A
h1_bp:
  addi t3, t2, 1
  sw t2, 0(t1)
h1_wp_next:
  lw t4, 0(t1)
  hrestore
h1_mret:
  mret

  .balign 8
h2:
  hsave
  log_entry 2
  li t2, 1
  la t1, state
  sw t2, ST_DONE2(t1)
  hrestore
  mret

h_bad:
  OD_FAIL(7)

  IRQ_VTAB vtab, h_bad

  .data
  .balign 16
state:
  .space 48
  .balign 16
wword:
  .word 0
