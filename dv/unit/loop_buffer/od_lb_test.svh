// od_lb_test: one named seed of the loop-buffer unit testbench. Each cycle it drives the inputs
// one time step after the rising edge (an asserted reset takes effect at once, as the
// asynchronous reset does), and two steps later compares every output of od_loop_buffer with
// the model: lk_hit_o, evt_hit_o, f2_hit_o, f2_rdata_o on a hit (also against the ITCM image of
// the line as it was when F1 requested it), dbg_valid_o, and the debug response (V, E, L once a
// response was registered since reset; line address and data when the line was allocated since
// reset). The twin instance, which never sees a debug read, must give the same lookup and F2
// outputs. od_lb_meas adds the model-free checks and the targets. The model then takes the
// cycle's inputs. The run stops at the first cycle with a mismatch.
class od_lb_test;
  local virtual od_lb_if vif;
  local od_lb_cfg        cfg;
  local od_lb_rng        rng;
  local od_lb_model      model;
  local od_lb_gen        gen;
  local od_lb_meas       meas;
  local od_lb_in_t       in;
  local int unsigned     cycle;
  local bit              failed;
  local int unsigned     counts[string];
  local data_t           truth_f2;  // ITCM image of the F2 line when F1 requested it

  function new(virtual od_lb_if vif, od_lb_cfg cfg);
    this.vif   = vif;
    this.cfg   = cfg;
    this.rng   = new(cfg.name);
    this.model = new();
    this.gen   = new(cfg, rng, model);
    this.meas  = new(cfg, gen, model);
    cycle      = 0;
    failed     = 1'b0;
    truth_f2   = '0;
  endfunction

  local function void count(string ev);
    if (counts.exists(ev)) counts[ev]++;
    else counts[ev] = 1;
  endfunction

  local function int unsigned get(string ev);
    return counts.exists(ev) ? counts[ev] : 0;
  endfunction

  local function void drive(od_lb_in_t i);
    vif.rst_ni       = i.rst_n;
    vif.test_en_i    = i.test_en;
    vif.lk_cand_i    = i.cand;
    vif.lk_sel_i     = i.sel;
    vif.lk_line_i    = i.line;
    vif.lk_fire_i    = i.fire;
    vif.f2_kill_i    = i.kill;
    vif.f2_fault_i   = i.fault;
    vif.f2_wdata_i   = i.wdata;
    vif.hwl_arm_i    = i.arm;
    vif.hwl_start_i  = i.start;
    vif.hwl_last_i   = i.last;
    vif.lock_mode_i  = i.lock_mode;
    vif.unlock_all_i = i.unlock_all;
    vif.inval_all_i  = i.inval_all;
    vif.dbg_req_i    = i.dbg_req;
    vif.dbg_set_i    = i.dbg_set;
    vif.dbg_way_i    = i.dbg_way;
    // line pairs are exercised at the top level only; commits come on slot 0 (run)
    vif.lk_pair_i    = 1'b0;
    vif.cm_valid_i   = {1'b0, i.cm_valid};
    vif.cm_line_i    = {i.cm_line, i.cm_line};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Events of a cycle, from the model state at its start and its inputs
  // ---------------------------------------------------------------------------------------------
  local function void events(od_lb_in_t i);
    od_lb_f2_t   d;
    od_lb_look_t r;
    bit          any_e0;
    if (!i.rst_n) return;
    d = model.f2_decide(i);
    r = model.selected(i, d);
    if (i.fire) count("fire");
    if (i.fire && r.hit) count("hit");
    if (i.fire && r.bypass) count("bypass_hit");
    if (i.fire && r.masked) count("victim_masked");
    if (i.fire && r.alias_tag) count("alias_tag");
    if (i.fire && !od_lb_model::in_itcm(i.line)) count("not_itcm");
    if (i.fire && i.sel == '0) count("sel_zero");
    if (d.alloc) count(d.inv[d.victim] ? "alloc_invalid" : "alloc_evict");
    if (d.alloc && i.lock_mode) count("lock_alloc");
    if (d.alloc && i.inval_all) count("alloc_inval_same");
    if (d.alloc && i.test_en) count("test_en_alloc");
    if (d.miss && !d.alloc) count(model.all_locked(d.s2) ? "locked_full_pass" : "held_full_pass");
    if (d.miss && !d.alloc) count("pass_through");
    if (d.use_ && d.hold) count("use_held");
    if (d.use_ && !d.hold) count("use_free");
    if (model.f2_valid && i.kill) begin
      count(model.f2_hit ? "kill_hit" : (d.in2 ? "kill_miss" : "kill_axi"));
    end
    if (model.f2_valid && i.fault) count("fault");
    if (i.unlock_all) count("unlock");
    if (i.inval_all) count("inval");
    if (i.fire && r.hit && i.inval_all) count("hit_then_inval");
    if (i.dbg_req) count("dbg_read");
    if (model.rsp_valid && model.rsp_v) count("dbg_valid_line");
    any_e0 = 1'b0;
    for (int s = 0; s < Sets; s++) for (int w = 0; w < Ways; w++) any_e0 |= !model.e[s][w];
    if (i.arm == 2'b00 && any_e0 && model.num_valid() > 0) count("release");
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------------------------
  local function void cmp(ref string msg[$], input string name, input bit [63:0] exp,
                          input bit [63:0] got);
    if (exp !== got) begin
      msg.push_back($sformatf("%s: expected %0h got %0h", name, exp, got));
    end
  endfunction

  local function void check();
    string      msg[$];
    od_lb_exp_t x;
    x = model.eval(in);
    if (model.err != "") msg.push_back({"testbench (illegal stimulus): ", model.err});
    cmp(msg, "lk_hit_o", 64'(x.lk_hit), 64'(vif.lk_hit_o));
    cmp(msg, "evt_hit_o", 64'(x.evt_hit), 64'(vif.evt_hit_o));
    cmp(msg, "f2_hit_o", 64'(x.f2_hit), 64'(vif.f2_hit_o));
    if (x.f2_hit) begin
      cmp(msg, "f2_rdata_o", x.f2_rdata, vif.f2_rdata_o);
      cmp(msg, "f2_rdata_o (ITCM image when requested)", truth_f2, vif.f2_rdata_o);
    end
    cmp(msg, "dbg_valid_o", 64'(x.dbg_valid), 64'(vif.dbg_valid_o));
    if (x.dbg_have) begin
      cmp(msg, "dbg_v_o", 64'(x.dbg_v), 64'(vif.dbg_v_o));
      cmp(msg, "dbg_e_o", 64'(x.dbg_e), 64'(vif.dbg_e_o));
      cmp(msg, "dbg_l_o", 64'(x.dbg_l), 64'(vif.dbg_l_o));
      if (x.dbg_known) begin
        cmp(msg, "dbg_line_o", 64'(x.dbg_line), 64'(vif.dbg_line_o));
        cmp(msg, "dbg_data_o", x.dbg_data, vif.dbg_data_o);
      end
    end
    // the twin sees no debug read: debug reads must not change what fetch sees
    cmp(msg, "twin lk_hit_o", 64'(x.lk_hit), 64'(vif.tw_lk_hit_o));
    cmp(msg, "twin evt_hit_o", 64'(x.evt_hit), 64'(vif.tw_evt_hit_o));
    cmp(msg, "twin f2_hit_o", 64'(x.f2_hit), 64'(vif.tw_f2_hit_o));
    if (x.f2_hit) cmp(msg, "twin f2_rdata_o", x.f2_rdata, vif.tw_f2_rdata_o);
    cmp(msg, "twin dbg_valid_o", 64'(0), 64'(vif.tw_dbg_valid_o));
    if (cfg.mode == od_lb_cfg::MODE_DIRECTED) hand_check(msg);
    if (msg.size() > 0) begin
      failed = 1'b1;
      $display("FAIL seed %s/%s cycle %0d", CfgName, cfg.name, cycle);
      foreach (msg[i]) $display("     %s", msg[i]);
      context_dump();
    end
  endfunction

  // The values of the directed step, worked out by hand from the page
  local function void hand_check(ref string msg[$]);
    od_lb_step_t st;
    string       p;
    st = gen.cur_step;
    p  = $sformatf("scenario %0d (by hand): ", st.scen);
    if (st.chk_hit) begin
      count("dir_check");
      cmp(msg, {p, "lk_hit_o"}, 64'(st.exp_hit), 64'(vif.lk_hit_o));
    end
    if (st.chk_f2) begin
      count("dir_check");
      cmp(msg, {p, "f2_hit_o"}, 64'(st.exp_f2), 64'(vif.f2_hit_o));
    end
    if (st.chk_rsp) begin
      count("dir_check");
      cmp(msg, {p, "dbg_valid_o"}, 64'(1), 64'(vif.dbg_valid_o));
      cmp(msg, {p, "dbg_v_o"}, 64'(st.exp_v), 64'(vif.dbg_v_o));
      cmp(msg, {p, "dbg_e_o"}, 64'(st.exp_e), 64'(vif.dbg_e_o));
      cmp(msg, {p, "dbg_l_o"}, 64'(st.exp_l), 64'(vif.dbg_l_o));
      if (st.exp_line != '0) cmp(msg, {p, "dbg_line_o"}, 64'(st.exp_line), 64'(vif.dbg_line_o));
    end
  endfunction

  local function void context_dump();
    od_lb_f2_t   d;
    od_lb_look_t r;
    int unsigned s;
    d = model.f2_decide(in);
    r = model.selected(in, d);
    $display("     inputs: rst_n=%b fire=%b line=%07h sel=%b kill=%b fault=%b arm=%b lock=%b",
             in.rst_n, in.fire, in.line, in.sel, in.kill, in.fault, in.arm, in.lock_mode);
    $display("             unlock=%b inval=%b dbg_req=%b set=%0d way=%0d test_en=%b",
             in.unlock_all, in.inval_all, in.dbg_req, in.dbg_set, in.dbg_way, in.test_en);
    for (int i = 0; i < 2; i++) begin
      $display("             loop %0d start %08h last %08h", i, {in.start[i], 1'b0},
               {in.last[i], 1'b0});
    end
    for (int c = 0; c < NumLookup; c++) begin
      $display("             cand[%0d] %07h (set %0d)", c, in.cand[c],
               od_lb_model::set_of(in.cand[c]));
    end
    $display("     model F2: valid=%b line=%07h hit=%b way=%0d; hold=%b use=%b miss=%b alloc=%b",
             model.f2_valid, model.f2_line, model.f2_hit, model.f2_way, d.hold, d.use_, d.miss,
             d.alloc);
    $display("     model F1: hit=%b way=%0d bypass=%b masked=%b; victim of set %0d: way %0d",
             r.hit, r.way, r.bypass, r.masked, d.s2, d.victim);
    s = od_lb_model::set_of(in.line);
    for (int k = 0; k < 2; k++) begin
      if (k == 1 && s == d.s2) break;
      $display("     model set %0d (ptr %0d):", s, model.ptr[s]);
      for (int w = 0; w < Ways; w++) begin
        $display("       way %0d: line %07h V=%b E=%b L=%b known=%b data %016h", w,
                 model.line_at(s, w), model.v[s][w], model.e[s][w], model.l[s][w],
                 model.known[s][w], model.data[s][w]);
      end
      s = d.s2;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------------------------
  task run();
    od_lb_f2_t commit;  // the F2 decision of the cycle, for its commit
    // The asynchronous reset acts on its falling edge: start with it released for one time step
    // (registers hold their random initial values), then assert it
    in       = gen.idle();
    in.rst_n = 1'b1;
    drive(in);
    #1;
    in.rst_n = 1'b0;
    drive(in);
    model.reset();
    for (int k = 0; k < 3; k++) begin
      #2;
      check();
      @(posedge vif.clk_i);
      model.step(in);
      #1;
    end
    while (!failed && cycle < cfg.cycles) begin
      in = gen.next();
      // Every line that reaches the queue (used or allocated) commits in that same cycle, the
      // earliest a commit can come: a control write that follows the last line of a locked
      // pass (the bench's stand-in for the LBCTL that the core commits after every older
      // instruction) then finds that line committed, as in the core.
      commit = model.f2_decide(in);
      in.cm_valid = in.rst_n && (commit.use_ || commit.alloc);
      in.cm_line  = model.f2_line;
      if (!in.rst_n && model.f2_valid) count("reset_traffic");
      drive(in);
      if (!in.rst_n) model.reset();
      #2;
      check();
      if (failed) break;
      events(in);
      meas.cycle(cycle, in, vif.lk_hit_o, vif.f2_hit_o, vif.dbg_valid_o, vif.dbg_line_o,
                 vif.dbg_v_o, vif.dbg_e_o);
      if (meas.errs.size() > 0) begin
        failed = 1'b1;
        $display("FAIL seed %s/%s cycle %0d", CfgName, cfg.name, cycle);
        foreach (meas.errs[i]) $display("     %s", meas.errs[i]);
        context_dump();
        break;
      end
      truth_f2 = gen.truth_f1;
      @(posedge vif.clk_i);
      model.step(in);
      cycle++;
      #1;
      if (gen.done()) begin
        count("dir_complete");
        break;
      end
    end
  endtask

  function bit report();
    string ev[$];
    bit    ok;
    ok = !failed;
    foreach (meas.counts[k]) counts[k] = meas.counts[k];
    $display("     %s/%s: %0d cycles, %0d F1 fetches, %0d hits", CfgName, cfg.name, cycle,
             get("fire"), get("hit"));
    if (cfg.mode == od_lb_cfg::MODE_PROG) begin
      $display("     target: fetches of loop-nest lines after their first use: %0d, hits %0d",
               meas.repeat_n, meas.repeat_hit);
      $display("%s", $sformatf({"     target: fetches of locked while-loop bodies after the ",
                                "locked pass: %0d, hits %0d"}, meas.rerun_n, meas.rerun_hit));
      $display("     middle passes of single loops counted: %0d", meas.pass_n);
    end
    $display("     E-bit property checks on debug reads: %0d", meas.e_checks);
    foreach (counts[k]) $display("     event %-20s %0d", k, counts[k]);
    if (!failed) begin
      cfg.required(ev);
      foreach (ev[i]) begin
        if (get(ev[i]) == 0) begin
          $display("FAIL seed %s/%s: event %s never occurred", CfgName, cfg.name, ev[i]);
          ok = 1'b0;
        end
      end
      if (meas.repeat_n < cfg.min_repeat) begin
        $display("FAIL seed %s/%s: %0d repeat fetches measured, %0d required", CfgName,
                 cfg.name, meas.repeat_n, cfg.min_repeat);
        ok = 1'b0;
      end
      if (meas.rerun_n < cfg.min_rerun) begin
        $display("FAIL seed %s/%s: %0d while-loop rerun fetches measured, %0d required", CfgName,
                 cfg.name, meas.rerun_n, cfg.min_rerun);
        ok = 1'b0;
      end
      if (meas.pass_n < cfg.min_pass) begin
        $display("FAIL seed %s/%s: %0d middle passes measured, %0d required", CfgName,
                 cfg.name, meas.pass_n, cfg.min_pass);
        ok = 1'b0;
      end
    end
    return ok;
  endfunction
endclass
