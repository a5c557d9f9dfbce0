// od_irq_coverage: functional coverage of the interrupt points (test plan, doc/testplan.rst),
// sampled by the interrupt monitor (od_irq_monitor) at every measured entry and return: source
// class, priority, every preemption pair (the level of the interrupted handler and the priority
// of the new source), late arrival, tail chain, shadow-stack overflow and underflow, an entry
// from user mode, and what the interrupted program was doing (a MAC committing in the drain, a
// loop end at the interrupt point, a store draining to the ITCM, a divide killed and replayed
// after the return). Covergroups go to the coverage file (--coverage-user); the same bins are
// counted here by name for the summary printed at the end of the test. Only legal combinations
// are bins.
class od_irq_coverage;

  int hits[string];

  // 0 external level, 1 external edge, 2 bus error, 3 timer, 4 software
  covergroup cg_irq_entry with function sample(int s_class, int s_prio);
    cp_class: coverpoint s_class {
      bins ext_level = {0};
      bins ext_edge = {1};
      bins bus_error = {2};
      bins timer = {3};
      bins software = {4};
    }
    cp_prio: coverpoint s_prio {
      bins prio[] = {[1:15]};
    }
  endgroup

  // preemption pairs: interrupted level L and new priority P, 1 <= L < P <= 15, 105 bins
  covergroup cg_irq_pair with function sample(int s_pair);
    cp_pair: coverpoint s_pair {
      bins pair[] = {[0:104]};
    }
  endgroup

  covergroup cg_irq_event with function sample(int s_kind);
    cp_kind: coverpoint s_kind {
      bins late_arrival = {0};
      bins tail_chain = {1};
      bins overflow = {2};
      bins underflow = {3};
      bins from_user = {4};
      bins from_level0 = {5};
    }
  endgroup

  covergroup cg_irq_ctx with function sample(int s_ctx);
    cp_ctx: coverpoint s_ctx {
      bins mac_in_drain = {0};
      bins loop_end = {1};
      bins itcm_store_drain = {2};
      bins divide_replayed = {3};
    }
  endgroup

  function new();
    cg_irq_entry = new();
    cg_irq_pair = new();
    cg_irq_event = new();
    cg_irq_ctx = new();
  endfunction

  local function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  static function int pair_index(int unsigned l, int unsigned p);
    return int'((l - 1) * 15 - ((l - 1) * l) / 2 + (p - l - 1));
  endfunction

  local function void event_bin(int k, string name);
    cg_irq_event.sample(k);
    hit({"cg_irq_event.", name});
  endfunction

  local function void ctx_bin(int k, string name);
    cg_irq_ctx.sample(k);
    hit({"cg_irq_ctx.", name});
  endfunction

  function void sample_entry(int cls, int unsigned prio, int unsigned level, bit late, bit ovf,
                             bit from_user, bit mac, bit loop_end, bit drain);
    string names[5] = '{"ext_level", "ext_edge", "bus_error", "timer", "software"};
    cg_irq_entry.sample(cls, int'(prio));
    hit({"cg_irq_entry.", names[cls]});
    if (level >= 1 && prio > level && prio <= 15) begin
      cg_irq_pair.sample(pair_index(level, prio));
      hit($sformatf("cg_irq_pair.%0d_%0d", level, prio));
    end
    if (late) event_bin(0, "late_arrival");
    if (ovf) event_bin(2, "overflow");
    if (from_user) event_bin(4, "from_user");
    if (level == 0) event_bin(5, "from_level0");
    if (mac) ctx_bin(0, "mac_in_drain");
    if (loop_end) ctx_bin(1, "loop_end");
    if (drain) ctx_bin(2, "itcm_store_drain");
  endfunction

  function void sample_event(string name);
    if (name == "tail_chain") event_bin(1, name);
    else if (name == "underflow") event_bin(3, name);
  endfunction

  function void sample_ctx_div();
    ctx_bin(3, "divide_replayed");
  endfunction

  function void report();
    int n_pairs;
    string s;
    n_pairs = 0;
    s = "";
    foreach (hits[k]) begin
      if (k.substr(0, 10) == "cg_irq_pair") n_pairs++;
      else s = {s, $sformatf(" %s=%0d", k, hits[k])};
    end
    $display("COVERAGE irq: %0d of 105 preemption pairs;%s", n_pairs, s);
  endfunction

endclass
