// od_axis_test: one run of the AXI-slave testbench for a named test. Every cycle, after the
// falling edge: maybe a reset pulse; the master generates and drives, the core-class requesters
// drive; one time step later the master and the core sample the settled outputs (handshakes,
// responses, read data), and the counters of the measurement window advance. After the traffic
// cycles the master stops generating and drains; the top then compares every RAM word with the
// reference memory. Performance tests compare the measured rates with the slave page's targets.
class od_axis_test;
  virtual od_axis_if vif;
  od_axis_cfg        cfg;
  od_axis_rng        rng;
  od_axis_model      model;
  od_axis_status     st;
  od_axis_master     mst;
  od_axis_core       core;
  int unsigned       resets;
  int unsigned       forced;
  int unsigned       slv_words[NumTcm];
  int unsigned       win_cycles;
  int unsigned       win_w;
  int unsigned       win_r;

  function new(virtual od_axis_if vif, od_axis_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    rng      = new(cfg.name);
    model    = new();
    st       = new(cfg.name);
    mst      = new(vif, cfg, rng, model, st);
    core     = new(vif, cfg, rng, model, st);
    // Initial contents: random bytes, all known (the top loads the same into the RAMs)
    for (int t = 0; t < NumTcm; t++) begin
      for (int i = 0; i < tcm_size(t); i++) begin
        model.mem[t][i]   = 8'(rng.next());
        model.known[t][i] = 1'b1;
      end
    end
  endfunction

  task automatic reset_cycles(int unsigned n);
    vif.rst_ni = 1'b0;
    mst.on_reset();
    core.clear();
    mst.drive();
    vif.axi_req.aw_valid = 1'b0;
    vif.axi_req.w_valid  = 1'b0;
    vif.axi_req.ar_valid = 1'b0;
    vif.x_core_req       = '0;
    vif.y_core_req       = '0;
    vif.fetch_req        = '0;
    repeat (n) @(negedge vif.clk_i);
    vif.rst_ni = 1'b1;
  endtask

  task automatic cycle(bit measure);
    @(negedge vif.clk_i);
    st.cycle++;
    if (cfg.reset_gap != 0 && mst.enable && rng.below(cfg.reset_gap) == 0) begin
      resets++;
      reset_cycles(rng.range(1, 4));
    end
    mst.generate_one();
    mst.drive();
    core.drive();
    #1;
    mst.sample();
    mst.count_grants();
    core.sample();
    if (measure) begin
      win_cycles++;
      for (int t = 0; t < NumTcm; t++) begin
        for (int b = 0; b < NB; b++) slv_words[t] += 32'(vif.slv_gnt[t][b]);
      end
      forced += 32'(vif.force_slot);
      if (vif.axi_req.w_valid && vif.axi_rsp.w_ready) win_w++;
      if (vif.axi_rsp.r_valid && vif.axi_req.r_ready) win_r++;
    end
  endtask

  task automatic run();
    bit measuring;
    vif.rst_ni     = 1'b0;
    vif.axi_req    = '0;
    vif.x_core_req = '0;
    vif.y_core_req = '0;
    vif.fetch_req  = '0;
    repeat (4) @(negedge vif.clk_i);
    vif.rst_ni  = 1'b1;
    mst.enable  = 1'b1;
    core.enable = 1'b1;
    for (int unsigned c = 0; c < cfg.cycles && !st.failed(); c++) begin
      measuring = (c >= cfg.warmup);
      if (c == cfg.warmup) core.clear_counts();
      cycle(measuring);
    end
    // Drain: no new bursts; core traffic stops too so that the drain is quick
    mst.enable  = 1'b0;
    core.enable = 1'b0;
    for (int unsigned c = 0; c < 40000 && mst.busy() && !st.failed(); c++) cycle(1'b0);
    if (mst.busy() && !st.failed()) st.error("bursts still outstanding after the drain");
    repeat (4) cycle(1'b0);
  endtask

  function real rate(int unsigned n, int unsigned d);
    return (d == 0) ? 0.0 : real'(n) / real'(d);
  endfunction

  // Performance targets and the run summary; returns pass
  function bit report();
    real bw;
    real br;
    real lost;
    bw   = rate(win_w, win_cycles);
    br   = rate(win_r, win_cycles);
    lost = rate(core.lost[2], core.wanted[2]);
    $display("%s/%s: %0d cycles, %0d W beats, %0d R beats, %0d B, %0d R bursts", Variant,
             cfg.name, st.cycle, mst.n_w, mst.n_r, mst.n_b, mst.n_rlast);
    $display("  SLVERR B %0d R %0d, exclusive %0d, narrow %0d, FIXED %0d INCR %0d WRAP %0d",
             mst.n_err_b, mst.n_err_r, mst.n_excl, mst.n_narrow, mst.n_kind[0], mst.n_kind[1],
             mst.n_kind[2]);
    $display("  outstanding seen: write %0d read %0d (limit %0d); resets %0d", mst.max_wr_out,
             mst.max_rd_out, NOut, resets);
    if (cfg.perf_wr || cfg.perf_rd) begin
      $display("  PERF %s/%s: W %.3f R %.3f beats/cycle, slave words/cycle at TCM %0d %.3f,",
               Variant, cfg.name, bw, br, cfg.perf_tcm, rate(slv_words[cfg.perf_tcm], win_cycles));
      $display("  PERF %s/%s: Y core lost %0d of %0d wanted cycles (%.2f %%), forced %0d",
               Variant, cfg.name, core.lost[2], core.wanted[2], 100.0 * lost, forced);
      if (cfg.perf_wr && bw < cfg.min_bpc) begin
        st.error($sformatf("write rate %.3f below the target %.3f", bw, cfg.min_bpc));
      end
      if (cfg.perf_rd && br < cfg.min_bpc) begin
        st.error($sformatf("read rate %.3f below the target %.3f", br, cfg.min_bpc));
      end
      if (bw + br < cfg.min_sum_bpc) begin
        st.error($sformatf("combined rate %.3f below the target %.3f", bw + br, cfg.min_sum_bpc));
      end
      if (lost > cfg.max_lost) begin
        st.error($sformatf("core lost %.3f of its cycles (limit %.3f)", lost, cfg.max_lost));
      end
    end
    return !st.failed();
  endfunction
endclass
