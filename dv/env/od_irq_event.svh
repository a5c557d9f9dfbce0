// od_irq_event: one scheduled change of an interrupt pin (od_irq_driver): at the agent cycle
// `cycle` the pin `id` takes `value`, `phase_ps` picoseconds after that cycle's rising clock
// edge (a random phase when phase_ps is negative), so that the synchronizer sees an input
// asynchronous to the core clock.
class od_irq_event;
  longint unsigned cycle;
  int unsigned     id;
  bit              value;
  int              phase_ps;

  function new(longint unsigned c, int unsigned i, bit v, int p);
    cycle = c;
    id = i;
    value = v;
    phase_ps = p;
  endfunction
endclass
