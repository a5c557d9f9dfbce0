// od_irq_storm: random interrupt traffic on the pins, for the storm tests. While running, in
// every cycle with probability 1/mean it picks one pin of the edge mask or the level mask:
// an edge pin gets a pulse of 1 to 4 cycles; a level pin that is low is raised and held for
// hold_min to hold_max cycles, then dropped (so a level can be dropped before or after its
// claim, and a level held through its handler requests again after the complete). The program
// chooses the masks and the rate (od_irq_mbox commands) or the test gives them as plusargs:
//   +irq_storm=MEAN  +irq_edge_mask=HEX  +irq_level_mask=HEX  +irq_hold=MIN:MAX
// Draws are $urandom, so the simulation seed of the test fixes the traffic.
class od_irq_storm;

  od_irq_driver    drv;
  int unsigned     n_ext;
  bit              running;
  int unsigned     mean;
  bit [63:0]       edge_mask;
  bit [63:0]       level_mask;
  int unsigned     hold_min;
  int unsigned     hold_max;
  longint unsigned level_until[64];   // agent cycle at which a raised level is dropped
  longint unsigned n_edges;
  longint unsigned n_levels;

  function new(od_irq_driver d, int unsigned n);
    string s;
    int unsigned a;
    int unsigned b;
    drv = d;
    n_ext = n;
    running = 1'b0;
    mean = 50;
    edge_mask = '0;
    level_mask = '0;
    hold_min = 8;
    hold_max = 200;
    n_edges = 0;
    n_levels = 0;
    foreach (level_until[i]) level_until[i] = 0;
    if ($value$plusargs("irq_edge_mask=%h", edge_mask)) begin end
    if ($value$plusargs("irq_level_mask=%h", level_mask)) begin end
    if ($value$plusargs("irq_hold=%s", s)) begin
      if ($sscanf(s, "%d:%d", a, b) == 2 && a > 0 && b >= a) begin
        hold_min = a;
        hold_max = b;
      end
    end
    if ($value$plusargs("irq_storm=%d", a)) begin
      mean = (a == 0) ? 1 : a;
      running = 1'b1;
    end
    if (n_ext < 64) begin
      edge_mask &= (64'd1 << n_ext) - 1;
      level_mask &= (64'd1 << n_ext) - 1;
    end
  endfunction

  function void start(int unsigned m);
    mean = (m == 0) ? 1 : m;
    running = 1'b1;
  endfunction

  function void stop();
    running = 1'b0;
  endfunction

  // One cycle of traffic (called by the agent after the driver advanced its cycle)
  function void tick();
    bit [63:0] any;
    int unsigned pick;
    int unsigned n;
    // drop the levels whose hold time is over, also after the storm stopped
    for (int unsigned i = 0; i < n_ext; i++) begin
      if (level_until[i] != 0 && drv.cycle >= level_until[i]) begin
        drv.set_at(i, 0, 1'b0);
        level_until[i] = 0;
      end
    end
    if (!running) return;
    if ($urandom_range(mean - 1, 0) != 0) return;
    any = edge_mask | level_mask;
    if (any == '0) return;
    n = $countones(any);
    pick = $urandom_range(n - 1, 0);
    for (int unsigned i = 0; i < n_ext; i++) begin
      if (!any[i]) continue;
      if (pick != 0) begin
        pick--;
        continue;
      end
      if (edge_mask[i] && (!level_mask[i] || $urandom_range(1, 0) == 0)) begin
        drv.pulse_at(i, 0, $urandom_range(4, 1));
        n_edges++;
      end else if (level_until[i] == 0) begin
        drv.set_at(i, 0, 1'b1);
        level_until[i] = drv.cycle + longint'($urandom_range(hold_max, hold_min));
        n_levels++;
      end
      break;
    end
  endfunction

  function void clear();
    foreach (level_until[i]) level_until[i] = 0;
  endfunction

endclass
