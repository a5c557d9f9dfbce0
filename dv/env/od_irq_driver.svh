// od_irq_driver: drives the interrupt pins irq_i of od_dsp_top (od_tb_if.irq). Pin changes are
// scheduled per agent cycle (od_irq_event) and applied at a phase of the core clock between
// 0.05 ns and 2.15 ns after the rising edge (before the sampling strobe of the agents), random
// unless the event fixes it, so the inputs are asynchronous to clk_i as the integration page
// requires; the two-flop synchronizer of the controller then decides in which cycle each change
// is seen (the monitor measures from there).
// The agent cycle counts rising edges after the release of rst_ni; a reset drops every
// scheduled event and lowers every pin.
class od_irq_driver;

  localparam int PhaseMinPs = 50;
  localparam int PhaseMaxPs = 2150;

  virtual od_tb_if   vif;
  int unsigned       n_ext;
  longint unsigned   cycle;
  od_irq_event       sched[longint unsigned][$];
  bit [63:0]         pins;          // value of every pin after the scheduled changes
  longint unsigned   n_changes;
  longint unsigned   n_pulses;

  function new(virtual od_tb_if v, int unsigned n);
    vif = v;
    n_ext = n;
    cycle = 0;
    pins = '0;
    n_changes = 0;
    n_pulses = 0;
  endfunction

  // Pin `id` takes `value` in `delay` cycles from now, after the phase (0 counts as 1: the
  // current cycle's edge has passed)
  function void set_at(int unsigned id, longint unsigned delay, bit value, int phase_ps = -1);
    od_irq_event e;
    if (id >= n_ext) return;
    e = new(cycle + ((delay == 0) ? 1 : delay), id, value, phase_ps);
    sched[e.cycle].push_back(e);
  endfunction

  // A pulse of `width` cycles starting in `delay` cycles
  function void pulse_at(int unsigned id, longint unsigned delay, int unsigned width,
                         int phase_ps = -1);
    if (id >= n_ext) return;
    set_at(id, delay, 1'b1, phase_ps);
    set_at(id, delay + ((width == 0) ? 64'd1 : 64'(width)), 1'b0, phase_ps);
    n_pulses++;
  endfunction

  function void drop_all();
    sched.delete();
    pins = '0;
    vif.irq = '0;
  endfunction

  local task apply(od_irq_event e);
    int p;
    p = (e.phase_ps < 0) ? int'($urandom_range(PhaseMaxPs, PhaseMinPs)) : e.phase_ps;
    if (p < PhaseMinPs) p = PhaseMinPs;
    if (p > PhaseMaxPs) p = PhaseMaxPs;
    #(p * 1ps);
    // a reset in between drops the change
    if (vif.rst_n !== 1'b1) return;
    vif.irq[e.id] = e.value;
    n_changes++;
  endtask

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        cycle = 0;
        if (pins != '0 || sched.size() != 0) drop_all();
        continue;
      end
      cycle++;
      if (sched.exists(cycle)) begin
        foreach (sched[cycle][i]) begin
          automatic od_irq_event e = sched[cycle][i];
          pins[e.id] = e.value;
          fork
            apply(e);
          join_none
        end
        sched.delete(cycle);
      end
    end
  endtask

endclass
