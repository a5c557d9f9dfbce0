/*
 * irq_sweep_first: a second request around the first instruction of a handler (doc/testplan.rst,
 * Interrupt sweeps). Request A (priority 6) interrupts the worst-case load of irq_latency; its
 * handler starts with a divide, a MAC and two ITCM stores. Request B arrives at every gap from 0
 * to 40 cycles after A, below A (priority 3) and above A (priority 9: a preemption of the first
 * handler instructions); the bench checks that B reached every cycle from 4 before to 12 after
 * the cycle in which A's first handler instruction is in D in an undisturbed trial
 * (+irq_sweep=first, sweep_at is that instruction). The monitor holds every entry to 12 cycles
 * and every return to 8.
 */
#define PHASES 1
#define GMIN   0
#define GMAX   40
#define PRIO_L 3
#define CHAIN  0
#define GSKEW  0
#define SWEEP_AT_FIRST
#include "irq_sweep.inc"
