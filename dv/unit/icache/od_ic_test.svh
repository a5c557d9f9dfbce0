// od_ic_test: one named seed of the instruction-cache unit bench: builds the environment,
// resets the cache, runs the directed scenario or the random sequence of the seed, and reports
// the counts, the figures and every error (the run passes with none).
class od_ic_test;
  local virtual od_ic_if vif;
  local od_ic_cfg        cfg;
  local od_ic_rng        rng;
  local od_ic_env        env;

  function new(virtual od_ic_if vif, od_ic_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = new(cfg.name);
    this.env = new(vif, rng);
  endfunction

  task run();
    od_ic_dir  d;
    od_ic_cyc  c;
    od_ic_rand r;
    env.reset(4);
    env.idle(2);
    if (cfg.mode == od_ic_cfg::MODE_DIR && od_ic_cyc::has(cfg.name)) begin
      c = new(env, cfg, rng);
      c.run();
    end else if (cfg.mode == od_ic_cfg::MODE_DIR) begin
      d = new(env, cfg, rng);
      d.run();
    end else begin
      r = new(env, cfg, rng);
      r.run();
    end
    env.idle(4);
  endtask

  function bit report();
    string e[$];
    foreach (env.errs[i]) e.push_back(env.errs[i]);
    foreach (env.sb.errs[i]) e.push_back(env.sb.errs[i]);
    foreach (env.bus.errs[i]) e.push_back(env.bus.errs[i]);
    $display("     cycles %0d, responses %0d (%0d timed), killed %0d", env.cyc, env.sb.n_rsp,
             env.sb.n_timed, env.sb.n_killed);
    $display("     bursts %0d, single reads %0d (%0d withdrawn, %0d gave the port to a burst)",
             env.bus.n_burst, env.bus.n_single, env.bus.n_withdrawn, env.bus.n_yield);
    $display("     error beats %0d, most reads in flight %0d", env.bus.n_err_beats,
             env.bus.max_inflight);
    $display("     events: hit %0d miss %0d miss-cycle %0d prefetch %0d; parity pulses %0d",
             env.evt_cnt[EVT_HIT], env.evt_cnt[EVT_MISS], env.evt_cnt[EVT_MCYC],
             env.evt_cnt[EVT_PF], env.perr_cnt);
    $display("     model: lines written %0d (way 0 %0d, way 1 %0d), parity events %0d",
             env.model.n_writes, env.model.n_victim[0], env.model.n_victim[1], env.model.n_perr);
    $display("     inspections %0d", env.n_dbg_rsp);
    $display("FIGURE dbg_latency_max %0d", env.dbg_lat_max);
    if (env.sb.n_rsp == 0 && cfg.name != "regs") e.push_back("no response checked");
    foreach (e[i]) begin
      if (i < 400) $display("FAIL %s", e[i]);
    end
    if (e.size() > 400) $display("FAIL ... %0d errors in all", e.size());
    return e.size() == 0;
  endfunction
endclass
