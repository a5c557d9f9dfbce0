// od_tcm_test: one run of the TCM testbench for a named seed. Every cycle, after the falling
// edge: maybe a reset pulse; the requesters form their requests (the DTCM core only when the
// reference's core_gnt_o allows it); after one time step every output of the arbiter and the
// bank busy flags are compared with the reference (grants, priority selection per bank, bank
// requests, starve_o, force_o, limit_o, events), the read responses of the previous cycle's
// grants are checked against the reference memory, and the port-level guarantees are checked by
// od_tcm_bound; then the requesters and the reference take the rising edge. At the end the
// requesters finish their held requests and the top compares the whole RAM with the reference.
// The run stops at the first cycle with a mismatch.
class od_tcm_test;
  localparam int unsigned NumEvents = 16;
  typedef enum int unsigned {
    EvForced,        // forced slave slot
    EvForcedServed,  // a slave request served in a forced cycle
    EvStarving,      // a slave request served through the starving priority
    EvDrainFirst,    // drain granted ahead of the core (buffer full)
    EvBusy,          // bank busy (write-back buffer full)
    EvHold,          // a request while merged words wait for the RAM
    EvBypass,        // read of a word whose merged value is not in the RAM yet
    EvPartial,       // partial write granted
    EvFull,          // full write granted
    EvSlvRead,       // slave read granted
    EvSlvWrite,      // slave write granted
    EvDbg,           // debug access granted
    EvCoreRefused,   // ITCM data-side load refused
    EvFetch,         // fetch line granted
    EvLimitWrite,    // starvation limit written
    EvReset          // reset pulse under traffic
  } event_e;

  virtual od_tcm_if   vif;
  od_tcm_cfg          cfg;
  od_tcm_rng          rng;
  od_tcm_addr         ag;
  od_tcm_ref          ref_m;
  od_tcm_bound        bound;
  od_tcm_core_agent   core;
  od_tcm_fetch_agent  fetch;
  od_tcm_drain_agent  drain;
  od_tcm_slave_agent  slave;
  od_tcm_dbg_agent    dbg;
  int unsigned        ev[NumEvents];
  int unsigned        cycle;
  int unsigned        slv_words;
  int unsigned        fb_cycles;
  int unsigned        fb_slave;
  bit                 failed;
  bit                 finishing;
  int unsigned        since_reset;

  function new(virtual od_tcm_if vif, od_tcm_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    rng      = new(cfg.seed);
    ag       = new(rng, cfg);
    ref_m    = new();
    bound    = new();
    core     = new(rng, cfg, ag);
    fetch    = new(rng, cfg, ag);
    drain    = new(rng, cfg, ag);
    slave    = new(rng, cfg, ag);
    dbg      = new(rng, cfg, ag);
    for (int b = 0; b < NB; b++) begin
      for (int i = 0; i < Words; i++) begin
        ref_m.mem[b][i] = ag.data();
      end
    end
  endfunction

  function void error(string m);
    $display("%s %s/%s cycle %0d: %s", failed ? "    " : "FAIL", Variant, cfg.name, cycle, m);
    failed = 1'b1;
  endfunction

  function void check_bit(string what, logic got, bit exp);
    if (got !== exp) error($sformatf("%s expected %0b got %0b", what, exp, got));
  endfunction

  function void drive_idle();
    vif.core_req_i    = '0;
    vif.fetch_req_i   = '0;
    vif.drain_req_i   = '0;
    vif.drain_first_i = 1'b0;
    vif.slv_req_i     = '0;
    vif.dbg_req_i     = '0;
    vif.limit_wr_i    = '0;
    vif.ext_force     = 1'b0;
  endfunction

  function void clear_agents();
    core.clear();
    fetch.clear();
    drain.clear();
    slave.clear();
    dbg.clear();
    bound.clear();
  endfunction

  // Read responses due this cycle (grants of the previous cycle)
  function void check_responses();
    od_tcm_ref::rsp_exp_t e;
    logic                 rv;
    word_t                rd;
    string                pn;
    for (int p = 0; p < od_tcm_ref::NumPorts; p++) begin
      e = ref_m.rsp[p];
      case (p)
        od_tcm_ref::PortCore: begin
          rv = vif.core_rsp_o.rvalid;
          rd = vif.core_rsp_o.rdata;
          pn = "core";
        end
        od_tcm_ref::PortFetch: begin
          rv = e.valid;
          rd = word_t'(vif.fetch_rsp_o.rdata);
          pn = "fetch";
        end
        od_tcm_ref::PortSlv0: begin
          rv = vif.slv_rsp_o[0].rvalid;
          rd = vif.slv_rsp_o[0].rdata;
          pn = "slave bank 0";
        end
        od_tcm_ref::PortSlv1: begin
          rv = vif.slv_rsp_o[1].rvalid;
          rd = vif.slv_rsp_o[1].rdata;
          pn = "slave bank 1";
        end
        default: begin
          rv = vif.dbg_rsp_o.rvalid;
          rd = vif.dbg_rsp_o.rdata;
          pn = "debug";
        end
      endcase
      if (rv !== e.valid) begin
        error($sformatf("%s rvalid expected %0b got %0b", pn, e.valid, rv));
      end else if (e.valid && !ref_m.settle(e.bank, e.idx, rd)) begin
        error($sformatf("%s read data of bank %0d word %0d expected %s got %0h", pn, e.bank,
                        e.idx, ref_m.candidates(e.bank, e.idx), rd));
      end
    end
  endfunction

  function void check_bank_req(int b);
    req_t e;
    req_t g;
    e = ref_m.sel_req(b);
    g = vif.bank_req_o[b];
    if (g.valid !== e.valid) begin
      error($sformatf("bank_req_o[%0d].valid expected %0b got %0b (selected %s)", b, e.valid,
                      g.valid, ref_m.o_sel[b].name()));
      return;
    end
    if (!e.valid) return;
    if (g.we !== e.we || idx_of(g.addr) !== idx_of(e.addr) ||
        (e.we && (g.be !== e.be || g.wdata !== e.wdata))) begin
      error($sformatf("bank_req_o[%0d] expected we %0b word %0d be %0h data %0h, got we %0b %s",
                      b, e.we, idx_of(e.addr), e.be, e.wdata, g.we,
                      $sformatf("word %0d be %0h data %0h", idx_of(g.addr), g.be, g.wdata)));
    end
  endfunction

  function void check_outputs();
    check_bit("core_gnt_o", vif.core_gnt_o, ref_m.o_core_gnt);
    check_bit("fetch_rsp_o.gnt", vif.fetch_rsp_o.gnt, ref_m.o_fetch_gnt);
    check_bit("drain_gnt_o", vif.drain_gnt_o, ref_m.o_drain_gnt);
    check_bit("dbg_gnt_o", vif.dbg_gnt_o, ref_m.o_dbg_gnt);
    check_bit("starve_o", vif.starve_o, ref_m.o_starve);
    check_bit("force_o", vif.force_o, ref_m.force_q);
    check_bit("evt_stolen_o", vif.evt_stolen_o, ref_m.force_q);
    check_bit("evt_conflict_o", vif.evt_conflict_o, ref_m.o_conflict);
    if (vif.limit_o !== od_tcm_pkg::starve_cnt_t'(ref_m.limit_q)) begin
      error($sformatf("limit_o expected %0d got %0d", ref_m.limit_q, vif.limit_o));
    end
    for (int b = 0; b < NB; b++) begin
      check_bit($sformatf("slv_gnt_o[%0d]", b), vif.slv_gnt_o[b], ref_m.o_slv_gnt[b]);
      check_bit($sformatf("bank %0d busy_o", b), vif.bank_busy[b], ref_m.busy(b));
      check_bank_req(b);
    end
  endfunction

  function void count_events();
    req_t r;
    if (ref_m.force_q) ev[EvForced]++;
    if (ref_m.o_drain_gnt && ref_m.drain_first) ev[EvDrainFirst]++;
    if (ref_m.o_dbg_gnt) ev[EvDbg]++;
    if (IsItcm && ref_m.core.valid && !ref_m.o_core_granted) ev[EvCoreRefused]++;
    if (ref_m.o_fetch_granted) ev[EvFetch]++;
    if (ref_m.limit_wr.we) ev[EvLimitWrite]++;
    for (int b = 0; b < NB; b++) begin
      r = ref_m.sel_req(b);
      if (ref_m.busy(b)) ev[EvBusy]++;
      if (ref_m.pending(b) && r.valid) ev[EvHold]++;
      if (r.valid && !r.we && (ref_m.hold_slot(b, idx_of(r.addr)) >= 0 ||
                               (ref_m.mrg_v[b] && ref_m.mrg_idx[b] == idx_of(r.addr)))) begin
        ev[EvBypass]++;
      end
      if (r.valid && r.we && r.be == '1) ev[EvFull]++;
      if (r.valid && r.we && r.be != '1) ev[EvPartial]++;
      if (ref_m.o_slv_gnt[b]) begin
        slv_words++;
        if (r.we) ev[EvSlvWrite]++;
        else ev[EvSlvRead]++;
        if (ref_m.force_q) ev[EvForcedServed]++;
        else if (ref_m.limit_q != 0 && ref_m.wait_q[b] >= ref_m.limit_q) ev[EvStarving]++;
      end
    end
  endfunction

  function bit event_needed(event_e e);
    case (e)
      EvForced, EvForcedServed: return !cfg.free_bank &&
                                       (cfg.p_core >= 600 || cfg.p_fetch >= 600);
      EvStarving:               return 1'b0;
      EvDrainFirst:             return cfg.p_store >= 400;
      EvBusy, EvPartial:        return cfg.p_store > 0 || cfg.p_slv_part > 0;
      EvHold:                   return (cfg.p_store > 0 || cfg.p_slv_part > 0) &&
                                       (cfg.p_core > 0 || cfg.p_fetch > 0);
      EvBypass:                 return cfg.p_hot >= 950;
      EvFull:                   return cfg.p_beat > 0 && cfg.p_slv_write > 0 &&
                                       cfg.p_slv_part < 1000;
      EvSlvRead:                return cfg.p_beat > 0 && cfg.p_slv_write < 1000;
      EvSlvWrite:               return cfg.p_beat > 0 && cfg.p_slv_write > 0;
      EvDbg:                    return cfg.p_dbg > 0;
      EvCoreRefused:            return IsItcm && cfg.p_core > 0;
      EvFetch:                  return IsItcm && cfg.p_fetch > 0;
      EvLimitWrite:             return cfg.p_limit > 0;
      EvReset:                  return cfg.p_reset > 0;
      default:                  return 1'b0;
    endcase
  endfunction

  // Directed check: with the core (or fetch) on alternating banks, the slave gets every bank
  // the core leaves free
  function void check_free_bank();
    int unsigned cb;
    if (since_reset < 8) return;
    if (IsItcm) begin
      if (!ref_m.fetch.req) return;
      cb = bank_of(fetch_offset(ref_m.fetch.addr));
      if (vif.fetch_rsp_o.gnt !== 1'b1) error("free bank: fetch refused");
    end else begin
      if (!ref_m.core.valid) begin
        error("free bank: core stream interrupted");
        return;
      end
      cb = bank_of(ref_m.core.addr);
    end
    fb_cycles++;
    if (vif.force_o !== 1'b0) error("free bank: forced cycle");
    if (ref_m.slv[1 - cb].valid) begin
      if (vif.slv_gnt_o[1 - cb] !== 1'b1) error($sformatf("free bank %0d not given to slave",
                                                           1 - cb));
      else fb_slave++;
    end
  endfunction

  task reset_pulse(int unsigned len);
    vif.rst_ni = 1'b0;
    drive_idle();
    ref_m.reset();
    clear_agents();
    ev[EvReset]++;
    for (int unsigned i = 0; i < len; i++) begin
      #1;
      if (vif.force_o !== 1'b0 || vif.limit_o !== od_tcm_pkg::STARVE_LIMIT_RST ||
          vif.bank_busy !== '0 || vif.core_rsp_o.rvalid !== 1'b0 ||
          vif.dbg_rsp_o.rvalid !== 1'b0 || vif.slv_rsp_o[0].rvalid !== 1'b0 ||
          vif.slv_rsp_o[1].rvalid !== 1'b0) begin
        error($sformatf("in reset: force_o %0b limit_o %0d busy %02b rvalid core %0b dbg %0b",
                        vif.force_o, vif.limit_o, vif.bank_busy, vif.core_rsp_o.rvalid,
                        vif.dbg_rsp_o.rvalid));
      end
      @(negedge vif.clk_i);
      cycle++;
    end
    vif.rst_ni  = 1'b1;
    since_reset = 0;
  endtask

  // One cycle, entered just after the falling edge
  task step();
    bit slv_valid[NB];
    bit slv_gnt[NB];
    bit busy[NB];
    if (!finishing && rng.chance(cfg.p_reset)) reset_pulse(1 + rng.below(3));
    if (!finishing) slave.take_beat();
    // Requests of this cycle
    ref_m.drain       = drain.head();
    ref_m.drain_first = drain.full();
    ref_m.fetch       = finishing ? '0 : fetch.next();
    for (int b = 0; b < NB; b++) begin
      ref_m.slv[b] = slave.next(b);
    end
    ref_m.dbg = finishing ? dbg.req : dbg.next();
    ref_m.limit_wr.we    = !finishing && rng.chance(cfg.p_limit);
    ref_m.limit_wr.limit = od_tcm_pkg::starve_cnt_t'(rng.next());
    if (rng.chance(700)) begin
      case (rng.below(6))
        0:       ref_m.limit_wr.limit = 8'd0;
        1:       ref_m.limit_wr.limit = 8'd1;
        2:       ref_m.limit_wr.limit = 8'd2;
        3:       ref_m.limit_wr.limit = 8'd10;
        4:       ref_m.limit_wr.limit = 8'd255;
        default: ref_m.limit_wr.limit = 8'(3 + rng.below(20));
      endcase
    end
    ref_m.ext_force = !finishing && rng.chance(cfg.p_ext_force);
    // The DTCM core needs core_gnt_o, a function of registered state and the drain inputs
    ref_m.core = '0;
    ref_m.eval();
    ref_m.core = (finishing && !(IsItcm && core.req.valid)) ? '0 : core.next(ref_m.o_core_gnt);
    ref_m.eval();
    vif.core_req_i    = ref_m.core;
    vif.fetch_req_i   = ref_m.fetch;
    vif.drain_req_i   = ref_m.drain;
    vif.drain_first_i = ref_m.drain_first;
    vif.slv_req_i[0]  = ref_m.slv[0];
    vif.slv_req_i[1]  = ref_m.slv[1];
    vif.dbg_req_i     = ref_m.dbg;
    vif.limit_wr_i    = ref_m.limit_wr;
    vif.ext_force     = ref_m.ext_force;
    #1;
    check_responses();
    check_outputs();
    for (int b = 0; b < NB; b++) begin
      slv_valid[b] = ref_m.slv[b].valid;
      slv_gnt[b]   = vif.slv_gnt_o[b];
      busy[b]      = vif.bank_busy[b];
    end
    bound.cycle(cycle, slv_valid, slv_gnt, ref_m.dbg.valid, bank_of(ref_m.dbg.addr),
                vif.dbg_gnt_o, vif.force_o, vif.starve_o, ref_m.ext_force,
                32'(vif.limit_o), vif.core_gnt_o, vif.fetch_rsp_o.gnt,
                ref_m.drain_first && ref_m.drain.valid);
    foreach (bound.msg[i]) error(bound.msg[i]);
    if (cfg.free_bank && !finishing) check_free_bank();
    count_events();
    // Rising edge
    core.done(ref_m.o_core_granted);
    fetch.done(ref_m.o_fetch_granted);
    drain.done(ref_m.o_drain_gnt);
    for (int b = 0; b < NB; b++) begin
      slave.done(b, ref_m.o_slv_gnt[b]);
    end
    dbg.done(ref_m.o_dbg_gnt);
    ref_m.commit();
    since_reset++;
  endtask

  function bit idle();
    return drain.sb.size() == 0 && slave.q[0].size() == 0 && slave.q[1].size() == 0 &&
           !dbg.req.valid && !(IsItcm && core.req.valid) && !ref_m.pending(0) && !ref_m.pending(1);
  endfunction

  task run();
    drive_idle();
    vif.rst_ni = 1'b0;  // already low since the top's reset edge
    repeat (3) @(negedge vif.clk_i);
    vif.rst_ni  = 1'b1;
    since_reset = 0;
    for (cycle = 0; cycle < cfg.cycles && !failed; cycle++) begin
      if (cycle > 0) @(negedge vif.clk_i);
      step();
    end
    // Finish held requests and pending merges, then a few idle cycles
    finishing   = 1'b1;
    cfg.p_store = 0;
    for (int n = 0; n < 2000 && !failed && !idle(); n++) begin
      @(negedge vif.clk_i);
      step();
      cycle++;
    end
    if (!failed && !idle()) error("requests still pending 2000 cycles after the end");
    for (int n = 0; n < 4 && !failed; n++) begin
      @(negedge vif.clk_i);
      step();
      cycle++;
    end
    @(negedge vif.clk_i);
    drive_idle();
    #1;
  endtask

  // RAM word check after the run (called by the top with the backdoor value)
  function void check_ram(int unsigned b, int unsigned i, ram_word_t w);
    if (w !== ram_encode(ram_data(w))) begin
      error($sformatf("RAM bank %0d word %0d is %0h, check bits not valid (expected %0h)", b, i, w,
                      ram_encode(ram_data(w))));
    end
    if (!ref_m.settle(b, i, ram_data(w))) begin
      error($sformatf("RAM bank %0d word %0d holds %0h, expected %s", b, i, ram_data(w),
                      ref_m.candidates(b, i)));
    end
  endfunction

  function bit report();
    string s;
    s = "";
    for (int e = 0; e < NumEvents; e++) begin
      s = {s, $sformatf(" %s=%0d", event_e'(e), ev[e])};
    end
    $display("     %s/%s: %0d cycles, %0d slave words (%0d beats)", Variant, cfg.name, cycle,
             slv_words, slave.beats);
    $display("     max wait at limit 10: slave %0d/%0d debug %0d", bound.max_age[0],
             bound.max_age[1], bound.max_age[NB]);
    $display("     forced cycles: longest run %0d, most in limit + 1 cycles %0d", bound.max_run,
             bound.max_window);
    $display("     events:%s", s);
    if (cfg.window_max != 0 && !failed && bound.max_window > cfg.window_max) begin
      error($sformatf("%0d forced cycles in limit + 1 cycles, at most %0d specified",
                      bound.max_window, cfg.window_max));
    end
    if (cfg.window_max != 0) begin
      $display("     forced cycles %0d of %0d (%0.3f)", ev[EvForced], cycle,
               real'(ev[EvForced]) / real'(cycle));
    end
    if (cfg.free_bank) begin
      $display("     free bank: %0d checked cycles, slave served in %0d (%0.3f words/cycle)",
               fb_cycles, fb_slave, real'(slv_words) / real'(cycle));
      if (!failed && fb_slave * 100 < fb_cycles * 95) begin
        error($sformatf("free bank: slave served in only %0d of %0d cycles", fb_slave,
                        fb_cycles));
      end
    end
    if (!failed) begin
      for (int e = 0; e < NumEvents; e++) begin
        if (event_needed(event_e'(e)) && ev[e] == 0) begin
          error($sformatf("stimulus did not produce event %s", event_e'(e)));
        end
      end
    end
    return !failed;
  endfunction
endclass
