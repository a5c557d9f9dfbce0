/*
 * irq_sweep_entry: a second request during an interrupt entry (doc/testplan.rst, Interrupt
 * sweeps). Request A (priority 6) interrupts the worst-case load of irq_latency at 11 phases of
 * its loop body (A 16 to 26 cycles after the command); request B arrives at every cycle from 4
 * before to 12 after A, below A (priority 3: it waits, then a tail chain or a take after A's
 * return) and above A (priority 9: a late arrival or a preemption). The monitor holds every entry
 * to 12 cycles from the cycle its request is the highest takeable one, chained and late ones
 * included, and every return to 8; the bench checks that all 17 offsets were reached for both
 * levels (+irq_sweep=rise: the event is A's synchronized request).
 */
#define PHASES 11
#define GMIN   (-4)
#define GMAX   12
#define PRIO_L 3
#define CHAIN  0
#define GSKEW  0
#include "irq_sweep.inc"
