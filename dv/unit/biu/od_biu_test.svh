// od_biu_test: one run of the BIU testbench for a named test. Every cycle, after the falling
// edge: maybe a reset pulse; the slave, the fetch agent, the load-store agent and the error model
// drive; one time step later they sample the settled handshakes and responses and check them,
// and the read credits in use (reads accepted at the three request ports, R not yet taken) are
// checked against Cfg.axim_rd_outstanding. After the traffic cycles the agents stop generating
// and everything in flight drains. Measurement tests compare the measured rate or latency with
// the figures of the BIU page.
class od_biu_test;
  virtual od_biu_if vif;
  od_biu_cfg        cfg;
  od_biu_rng        rng;
  od_biu_status     st;
  od_biu_slave      slv;
  od_biu_fetch      fch;
  od_biu_lsu        lsu;
  od_biu_err_model  err;
  od_biu_dbg        dbg;
  int unsigned      rd_used;  // reads accepted and not answered on R
  int unsigned      win_cycles;

  function new(virtual od_biu_if vif, od_biu_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    rng      = new(cfg.name);
    st       = new(cfg.name);
    slv      = new(vif, cfg, rng, st);
    fch      = new(vif, cfg, rng, st, slv);
    lsu      = new(vif, cfg, rng, st, slv);
    err      = new(vif, cfg, rng, st, slv);
    dbg      = new(vif, cfg, rng, st, slv);
  endfunction

  function void idle_inputs();
    vif.axi_rsp  = '0;
    vif.line_req = '0;
    vif.ld_req   = '0;
    vif.st_req   = '0;
    vif.dbg_req  = '0;
  endfunction

  // In reset every valid and every status output is inactive
  function void check_reset_outputs();
    if (vif.axi_req.ar_valid || vif.axi_req.aw_valid || vif.axi_req.w_valid) begin
      st.error("AXI valid in reset");
    end
    if (vif.line_rsp.valid || vif.ld_rsp.valid || vif.ld_gnt || vif.st_gnt || vif.wr_err ||
        !vif.wr_idle || vif.ld_overlap || vif.dbg_gnt || vif.dbg_rsp.valid) begin
      st.error("request-side output active in reset");
    end
  endfunction

  task automatic reset_cycles(int unsigned n);
    vif.rst_ni = 1'b0;
    idle_inputs();
    slv.on_reset();
    fch.on_reset();
    lsu.on_reset();
    err.on_reset();
    dbg.on_reset();
    rd_used = 0;
    repeat (n) begin
      @(negedge vif.clk_i);
      st.cycle++;
      #1;
      check_reset_outputs();
    end
    vif.rst_ni = 1'b1;
  endtask

  task automatic cycle(bit gen, bit measure);
    @(negedge vif.clk_i);
    st.cycle++;
    if (gen && cfg.reset_gap != 0 && rng.below(cfg.reset_gap) == 0) begin
      st.count("reset");
      reset_cycles(rng.range(1, 4));
      @(negedge vif.clk_i);
      st.cycle++;
    end
    slv.drive();
    fch.drive(gen);
    lsu.drive(gen);
    err.drive(gen);
    dbg.drive(gen);
    #1;
    slv.sample();
    if (vif.line_req.valid && vif.line_req_ready) rd_used++;
    if (vif.ld_gnt) rd_used++;
    if (vif.dbg_gnt && !vif.dbg_req.we) rd_used++;
    if (slv.r_hs) rd_used--;
    if (rd_used > RdMax) st.error($sformatf("%0d reads accepted and not answered", rd_used));
    if (rd_used == RdMax) st.count("rd_credit_full");
    fch.sample(measure);
    lsu.sample(measure, rd_used == RdMax);
    err.sample();
    dbg.sample(measure);
    if (measure) win_cycles++;
  endtask

  task automatic run();
    int unsigned warm;
    int unsigned drain;
    idle_inputs();
    // the clock's first transition may be a falling one: let one rising edge act in reset first
    vif.rst_ni = 1'b0;
    @(posedge vif.clk_i);
    reset_cycles(3);
    warm = (cfg.perf != 0) ? 200 : 0;
    for (int unsigned c = 0; c < cfg.cycles && !st.failed(); c++) begin
      cycle(1'b1, c >= warm);
    end
    drain = 0;
    while (!st.failed() && drain < 5000 &&
           !(slv.idle() && lsu.idle() && dbg.idle() && fch.exp_q.size() == 0 && !fch.valid)) begin
      cycle(1'b0, 1'b0);
      drain++;
    end
    if (!st.failed() && drain >= 5000) st.error("traffic did not drain");
  endtask

  // Measured figures against the BIU page: a credit returns L + 2 cycles after its request was
  // taken (AR or AW/W register, response latency L, credit update), so N credits sustain
  // min(1, N / (L + 2)) requests per cycle; a load's response comes L + 2 cycles after its
  // request.
  function bit report();
    real expect_rate;
    real rate;
    int unsigned n;
    if (cfg.perf == 1 || cfg.perf == 2) begin
      n           = (cfg.perf == 1) ? RdMax : WrMax;
      expect_rate = real'(n) / real'(cfg.lat_min + 2);
      if (expect_rate > 1.0) expect_rate = 1.0;
      rate = real'((cfg.perf == 1) ? fch.win_accepted : lsu.win_stores) / real'(win_cycles);
      $display("PERF %s %s per cycle %.3f (specified %.3f, %0d credits, latency %0d)",
               cfg.name, (cfg.perf == 1) ? "lines" : "stores", rate, expect_rate, n,
               cfg.lat_min);
      if (rate < expect_rate - 0.01 || rate > expect_rate + 0.01) begin
        st.error("measured rate differs from the specified one");
      end
    end
    if (cfg.perf == 3) begin
      $display("PERF %s load latency %0d..%0d cycles over %0d loads (specified %0d)", cfg.name,
               lsu.lat_min_seen, lsu.lat_max_seen, lsu.loads, cfg.lat_min + 2);
    end
    if (cfg.perf == 4) begin
      $display("PERF %s debug access latency %0d..%0d cycles over %0d accesses (specified %0d)",
               cfg.name, dbg.lat_min_seen, dbg.lat_max_seen, dbg.accesses, cfg.lat_min + 3);
    end
    foreach (cfg.need[i]) begin
      // reordering between the read IDs needs two reads in flight
      if (cfg.need[i] inside {"rd_reorder", "dbg_rd_overtakes"} && RdMax < 2) continue;
      if (cfg.need[i] == "dbg_b_overtakes" && WrMax < 2) continue;
      if (st.seen(cfg.need[i]) == 0) st.error($sformatf("event %s never occurred", cfg.need[i]));
    end
    $display("EVENTS %s", events_line());
    return !st.failed();
  endfunction

  function string events_line();
    string s;
    s = "";
    foreach (st.events[k]) s = {s, $sformatf("%s=%0d ", k, st.events[k])};
    return s;
  endfunction
endclass
