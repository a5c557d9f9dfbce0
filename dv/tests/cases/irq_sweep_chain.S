/*
 * irq_sweep_chain: a second request around an MRET that tail-chains (doc/testplan.rst,
 * Interrupt sweeps). Request A (priority 6) interrupts the worst-case load of irq_latency; its
 * handler sets the pending bit of source C (priority 4) and ends with a loaded two-iteration
 * loop before its MRET, which enters C by a tail chain. Request B arrives at every gap from 100
 * to 163 cycles after A, below A and above C (priority 5: the newest best candidate of the chain, a
 * late arrival into the chain, or a preemption of C's handler) and above A (priority 9); the
 * bench checks that B reached every cycle from 4 before to 12 after the MRET's issue in an
 * undisturbed trial (+irq_sweep=mret, sweep_at is the chaining MRET). The monitor holds every
 * entry to 12 cycles (a chained source that was takeable before the MRET included) and every
 * return and tail chain to 8.
 */
#define PHASES 1
#define GMIN   0
#define GMAX   63
#define PRIO_L 5
#define CHAIN  1
#define GSKEW  100
#define SWEEP_AT_MRET
#include "irq_sweep.inc"
