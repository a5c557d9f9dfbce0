/*
 * irq_sweep_ret: a second request around an MRET that returns (doc/testplan.rst, Interrupt
 * sweeps). Request A (priority 6) interrupts the worst-case load of irq_latency; its handler
 * ends with a two-iteration loop (divide, MAC, ITCM stores, ITCM load) whose loop end is the
 * instruction before the MRET, which pops back to the loaded loop. Request B arrives at every
 * gap from 100 to 163 cycles after A, below A (priority 3: a tail chain, or a take after the pop)
 * and above A (priority 9: a preemption of the handler or of the return); the bench checks that
 * B reached every cycle from 4 before to 12 after the MRET's issue in an undisturbed trial
 * (+irq_sweep=mret, sweep_at is the MRET). The monitor holds every entry to 12 cycles and every
 * return and tail chain to 8.
 */
#define PHASES 1
#define GMIN   0
#define GMAX   63
#define PRIO_L 3
#define CHAIN  0
#define GSKEW  100
#define SWEEP_AT_MRET
#include "irq_sweep.inc"
