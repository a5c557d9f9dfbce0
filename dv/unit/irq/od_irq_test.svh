// od_irq_test: one named test of the interrupt-controller testbench. Every cycle it drives the
// inputs prepared at the end of the previous cycle (just after the rising edge), samples every
// output in the middle of the cycle, compares them with the reference model, steps the model and
// lets the stimulus and the trap-unit stand-in prepare the next cycle. The first mismatch stops
// the test with the cycle, the field and both values. At the end it reports the events and the
// measured latencies and fails when an event the test was written for did not occur.
class od_irq_test;
  virtual od_irq_if vif;
  od_irq_cfg        cfg;
  od_irq_rng        rng;
  od_irq_model      model;
  od_irq_trap_agent agent;
  od_irq_stim       stim;
  od_irq_latency    lat;
  string            cfg_name;
  int unsigned      n_ext;
  longint           cycle;
  int unsigned      errors;
  string            first_error;
  int unsigned      rst_left;
  int unsigned      n_resets;
  int unsigned      n_req_cycles;

  function new(virtual od_irq_if vif_i, od_irq_cfg cfg_i, string cfg_name_i, int unsigned n_ext_i,
               int unsigned depth, bit [31:0] base, int unsigned periph_bytes);
    vif      = vif_i;
    cfg      = cfg_i;
    cfg_name = cfg_name_i;
    n_ext    = n_ext_i;
    rng      = new(od_irq_rng::hash({cfg.name, "/", cfg_name}));
    model    = new(n_ext, periph_bytes);
    agent    = new(rng, cfg, n_ext, depth);
    stim     = new(rng, cfg, n_ext, base);
    lat      = new(n_ext + 5);
    errors   = 0;
    n_resets = 0;
  endfunction

  function od_irq_in_t idle();
    od_irq_in_t in;
    in      = '{default: 0};
    in.msie = 1;
    in.mtie = 1;
    in.meie = 1;
    return in;
  endfunction

  task drive(od_irq_in_t in);
    vif.rst_n             = !in.rst;
    vif.irq               = in.irq;
    vif.reg_req.valid     = in.req_valid;
    vif.reg_req.we        = in.req_we;
    vif.reg_req.addr      = in.req_addr;
    vif.reg_req.be        = in.req_be;
    vif.reg_req.wdata     = in.req_wdata;
    vif.level             = 4'(in.level);
    vif.thresh            = 4'(in.thresh);
    vif.msie              = in.msie;
    vif.mtie              = in.mtie;
    vif.meie              = in.meie;
    vif.claim             = in.claim;
    vif.claim_id          = 7'(in.claim_id);
    vif.complete          = in.complete;
    vif.complete_id       = 7'(in.complete_id);
    vif.bus_err           = in.bus_err;
    vif.bus_err_addr      = in.bus_err_addr;
  endtask

  function od_irq_out_t sample();
    od_irq_out_t o;
    o.cand_valid = vif.cand_valid;
    o.cand_id    = vif.cand_id;
    o.cand_prio  = vif.cand_prio;
    o.irq_req    = vif.irq_req;
    o.msip       = vif.msip;
    o.mtip       = vif.mtip;
    o.meip       = vif.meip;
    o.bus_err    = vif.bus_err_o;
    o.rsp_valid  = vif.reg_rsp.valid;
    o.rsp_rdata  = vif.reg_rsp.rdata;
    o.rsp_err    = vif.reg_rsp.err;
    o.limit_we   = vif.limit_wr.we;
    o.limit      = vif.limit_wr.limit;
    return o;
  endfunction

  function void fail(string msg);
    if (errors == 0) begin
      first_error = msg;
      $display("FAIL %s/%s cycle %0d: %s", cfg.name, cfg_name, cycle, msg);
    end
    errors++;
  endfunction

  function void check(string field, longint unsigned exp, longint unsigned obs);
    if (exp != obs) fail($sformatf("%s expected 0x%0h observed 0x%0h", field, exp, obs));
  endfunction

  function void compare(od_irq_out_t e, od_irq_out_t o, od_irq_in_t in);
    check("cand_valid", e.cand_valid, o.cand_valid);
    if (e.cand_valid && o.cand_valid) begin
      check("cand_id", e.cand_id, o.cand_id);
      check("cand_prio", e.cand_prio, o.cand_prio);
    end
    check("irq_req", e.irq_req, o.irq_req);
    check("msip", e.msip, o.msip);
    check("mtip", e.mtip, o.mtip);
    check("meip", e.meip, o.meip);
    check("bus_err_o", e.bus_err, o.bus_err);
    check("tcm_limit_wr.we", e.limit_we, o.limit_we);
    if (e.limit_we) check("tcm_limit_wr.limit", e.limit, o.limit);
    check("rsp.valid", e.rsp_valid, o.rsp_valid);
    if (e.rsp_valid) begin
      check("rsp.err", e.rsp_err, o.rsp_err);
      check("rsp.rdata", e.rsp_rdata, o.rsp_rdata);
    end
    if (errors != 0) begin
      $display("     inputs: level %0d thresh %0d mie %b%b%b claim %b/%0d complete %b/%0d",
               in.level, in.thresh, in.msie, in.mtie, in.meie, in.claim, in.claim_id,
               in.complete, in.complete_id);
      $display("     request: valid %b we %b addr 0x%08h be %b wdata 0x%08h", in.req_valid,
               in.req_we, in.req_addr, in.req_be, in.req_wdata);
      $display("     model winner %b/%0d", model.win_valid, model.win_id);
    end
  endfunction

  // In reset every control output is inactive
  function void check_reset(od_irq_out_t o);
    check("cand_valid in reset", 0, o.cand_valid);
    check("irq_req in reset", 0, o.irq_req);
    check("rsp.valid in reset", 0, o.rsp_valid);
    check("mtip in reset", 0, o.mtip);
    check("msip in reset", 0, o.msip);
    check("meip in reset", 0, o.meip);
    check("bus_err_o in reset", 0, o.bus_err);
  endfunction

  task run();
    od_irq_in_t  in;
    od_irq_in_t  nxt;
    od_irq_in_t  cur;
    od_irq_out_t o;
    od_irq_out_t e;
    in       = idle();
    in.rst   = 1;
    rst_left = 3;
    // a reset edge at time zero (two-state simulation starts from random values)
    vif.rst_n = 1'b1;
    #0.5;
    drive(in);
    for (cycle = 0; cycle < cfg.cycles && errors == 0; cycle++) begin
      @(posedge vif.clk);
      #1;
      drive(in);
      #4;
      o   = sample();
      cur = in;
      if (in.rst) begin
        check_reset(o);
        model.reset();
        agent.reset();
        stim.reset();
        lat.reset();
        cur.claim    = 0;
        cur.complete = 0;
      end else begin
        e = model.eval(in);
        compare(e, o, in);
        lat.observe(cycle, model, o);
        model.step(in);
        n_req_cycles += o.irq_req;
      end
      nxt = idle();
      stim.next(model, agent, cur, nxt);
      agent.next(o, cur, nxt);
      if (cfg.latency_mode && stim.fire_now) lat.arm(stim.tsrc, stim.tsrc < n_ext, cycle + 1);
      // reset: at the start, and pulses under traffic
      if (rst_left != 0) begin
        rst_left--;
      end else if (cycle > 100 && rng.chance(cfg.p_reset)) begin
        rst_left = rng.range(0, 2);
        n_resets++;
        nxt.rst = 1;
      end
      nxt.rst = nxt.rst || (rst_left != 0);
      in      = nxt;
    end
    report();
  endtask

  function void need(bit cond, int unsigned count, string what);
    if (cond && count == 0) fail($sformatf("the test produced no %s", what));
  endfunction

  function void report();
    if (errors == 0) begin
      need(1, agent.n_claims, "claim");
      need(1, agent.n_completes, "complete");
      need(!cfg.latency_mode, model.n_edge, "latched edge");
      need(!cfg.latency_mode, model.n_reads, "register read");
      need(!cfg.latency_mode, model.n_drop, "dropped candidate");
      need(!cfg.latency_mode, lat.n_runs, "measured winner run");
      need(cfg.latency_mode, lat.n_directed, "directed latency trial");
      need(cfg.need_up, model.n_step_up, "morph step up");
      need(cfg.need_down, model.n_step_down, "morph step down");
      need(cfg.need_up || cfg.need_down, model.n_limit, "cycle at the morph limit");
      need(cfg.need_late, agent.n_late, "late arrival");
      need(cfg.need_tail, agent.n_tail, "tail chain");
      need(cfg.need_full, agent.n_full, "take refused on a full stack");
      need(cfg.need_err, model.n_err, "unmapped access");
      need(cfg.need_err, model.n_starve_wr, "TCMSTARVE write");
      need(cfg.need_reset, n_resets, "reset under traffic");
      need(cfg.need_internal, model.n_mtip, "timer compare");
      need(cfg.need_internal, model.n_berr, "bus error");
      need(cfg.need_raw, agent.n_raw, "raw claim or complete");
      if (lat.errors != 0) fail(lat.first_error);
    end
    $display("tb_od_irq: %s/%s cycles %0d takes %0d nested %0d claims %0d completes %0d late %0d",
             cfg.name, cfg_name, cycle, agent.n_takes, agent.n_nest, agent.n_claims,
             agent.n_completes, agent.n_late);
    $display("  tail %0d full %0d ladders %0d raw %0d steps up %0d down %0d at-limit %0d edges %0d",
             agent.n_tail, agent.n_full, stim.n_ladders, agent.n_raw, model.n_step_up,
             model.n_step_down, model.n_limit, model.n_edge);
    $display("  reads %0d writes %0d unmapped %0d drops %0d mtip %0d berr %0d resets %0d req %0d",
             model.n_reads, model.n_writes, model.n_err, model.n_drop, model.n_mtip,
             model.n_berr, n_resets, n_req_cycles);
    if (lat.n_directed + lat.n_runs != 0) begin
      $display("  latency: %0d trials, %0d winner runs, min %0d max %0d cycles (documented %0d)",
               lat.n_directed, lat.n_runs, lat.lat_min, lat.lat_max, od_irq_latency::CandLatency);
    end
    if (lat.pin_max != 0) begin
      $display("  pin to request: min %0d max %0d cycles (documented %0d)", lat.pin_min,
               lat.pin_max, od_irq_latency::CandLatency + od_irq_latency::SyncCycles);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s", first_error);
  endfunction
endclass
