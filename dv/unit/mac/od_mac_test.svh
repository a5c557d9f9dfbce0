// od_mac_test: one named seed of the MAC unit testbench. Each cycle it applies the previous
// cycle's inputs to the reference model at the rising edge, drives the next inputs one time
// step later and, two steps after that, compares every output of od_mac with the model:
// acc_wr_e1_o, e2_valid_o, e2_result_o, e2_dflags_o, acc_wr_e2_o, w_acc_we_o, the written
// w_acc_wdata_o values, busy_o, pr_dflags_o, csr_rd_rsp_o (hit, and data on a hit), acc_v_o
// and ss_acc_o; it also compares od_mac_pkg::mac_req_from_instr() with the request decode of
// the MAC unit page. The run stops at the first cycle with a mismatch and prints the seed, the
// cycle, the instructions in E1, E2 and W with their operands and the accumulator values.
// Accumulators are not reset: after the first reset the model takes their values from
// ss_acc_o once (random initial state); everything after that is predicted.
class od_mac_test;
  local virtual od_mac_if vif;
  local od_mac_cfg        cfg;
  local od_mac_rng        rng;
  local od_mac_gen        gen;
  local od_mac_model      model;
  local od_mac_ctl_t      ctl;
  local od_mac_instr      e1;
  local int unsigned      cycle;
  local bit               failed;
  local int unsigned      counts[string];
  local bit               grid_seen[int];
  local bit               sweep_seen[int];
  local bit [3:0]         last_commit;  // accumulators committed at the previous edge

  function new(virtual od_mac_if vif, od_mac_cfg cfg);
    this.vif   = vif;
    this.cfg   = cfg;
    this.rng   = new(cfg.name);
    this.gen   = new(cfg, rng);
    this.model = new();
    cycle       = 0;
    failed      = 1'b0;
    last_commit = 4'd0;
  endfunction

  local function void count(string ev);
    if (counts.exists(ev)) counts[ev]++;
    else counts[ev] = 1;
  endfunction

  local function int unsigned get(string ev);
    return counts.exists(ev) ? counts[ev] : 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Driving
  // ---------------------------------------------------------------------------------------------
  local function void drive(od_mac_ctl_t c, od_mac_instr i);
    vif.rst_ni             = c.rst_n;
    vif.test_en_i          = c.test_en;
    vif.e1_adv_i           = c.e1_adv;
    vif.e2_adv_i           = c.e2_adv;
    vif.w_adv_i            = c.w_adv;
    vif.kill_e1_i          = c.kill_e1;
    vif.kill_e2_i          = c.kill_e2;
    vif.commit_i           = c.commit;
    vif.e1_pred_off_i      = (c.e1_adv && i.valid) ? i.pred_off : c.pred_off;
    vif.req_i              = i.req();
    vif.pr_idx_i           = c.pr_idx;
    vif.csr_rd_req_i.re    = c.csr_re;
    vif.csr_rd_req_i.addr  = c.csr_raddr;
    vif.csr_wr_i.we        = c.csr_we;
    vif.csr_wr_i.addr      = c.csr_waddr;
    vif.csr_wr_i.wdata     = c.csr_wdata;
    vif.ss_restore_i       = c.ss_restore;
    vif.ss_acc_i           = c.ss_acc;
    vif.ss_v_i             = c.ss_v;
  endfunction

  // The predicate the model registers is the one driven in the advancing cycle
  local function od_mac_ctl_t model_ctl(od_mac_ctl_t c, od_mac_instr i);
    od_mac_ctl_t m;
    m          = c;
    m.pred_off = (c.e1_adv && i.valid) ? i.pred_off : c.pred_off;
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Events at a rising edge (state and inputs of the cycle before it)
  // ---------------------------------------------------------------------------------------------
  local function void edge_events(od_mac_ctl_t c, od_mac_instr i);
    od_mac_kind_e k;
    bit [3:0]     e2_rd;
    bit [3:0]     w_wr;
    e2_rd = model.e2_valid ? model.e2_ins.rd_mask() : 4'd0;
    w_wr  = model.w_valid ? model.w_res.we : 4'd0;
    // E2 reads an accumulator committed at the previous edge (not rewritten by W)
    if (c.e2_adv && !c.kill_e2 && ((e2_rd & last_commit & ~w_wr) != 0)) begin
      count("rd_after_commit");
    end
    last_commit = (model.w_valid && c.w_adv && c.commit) ? model.w_res.we : 4'd0;
    if (model.w_valid && c.w_adv && c.commit) begin
      k = model.w_ins.kind();
      count("commit");
      if (model.w_res.po) begin
        count("pred_off_commit");
      end else begin
        count({"op_", od_mac_instr::kind_name(k)});
        if (k <= K_MACL && model.w_ins.f_frac()) count({"frac_", od_mac_instr::kind_name(k)});
        if (model.w_res.asat_pos) count("asat_pos");
        if (model.w_res.asat_neg) count("asat_neg");
        if (model.w_res.psat) count("psat");
        if (model.w_res.xsat) count("xsat");
        if (model.w_res.tie) count("tie");
        if (model.w_ins.tag >= 0) begin
          if (cfg.mode == od_mac_cfg::MODE_GRID) grid_seen[model.w_ins.tag] = 1'b1;
          if (cfg.mode == od_mac_cfg::MODE_SWEEP) sweep_seen[model.w_ins.tag] = 1'b1;
        end
      end
      if (c.kill_e2) count("flush_commit");
    end
    if (model.w_valid && c.w_adv && !c.commit) count("trap_w");
    if (model.w_valid && !c.w_adv) count("hold_w");
    if (model.e2_valid && c.kill_e2) count("kill_e2");
    if (model.e2_valid && !c.e2_adv && !c.kill_e2) count("hold_e2");
    if (model.e2_valid && c.e2_adv && !c.e1_adv && !c.kill_e2) count("bubble");
    if (i.valid && c.kill_e1 && !c.kill_e2) count("kill_e1");
    if (i.valid && c.e1_adv && !c.e2_adv && !c.kill_e1) count("loose");
    if (model.e2_valid && model.w_valid) begin
      if ((model.w_res.we & e2_rd) != 0) begin
        if (c.e2_adv && !c.kill_e2) begin
          count("fwd_w");
          // MAC accumulating onto the result of the MAC just before it
          if (model.e2_ins.kind() <= K_DOTSU && model.w_ins.kind() <= K_DOTSU) count("fwd_b2b");
        end
        if (!c.e2_adv && c.w_adv && c.commit) count("fwd_hold");
      end
    end
    if (c.csr_we) begin
      if (od_mac_model::csr_hit(c.csr_waddr)) count(c.csr_waddr[0] ? "csr_w_acch" : "csr_w_accl");
      else if (c.csr_waddr == 12'h800) count("csr_w_flags");
      else count("csr_w_other");
    end
    if (c.ss_restore) count("ss_restore");
    if (c.test_en && model.exp_busy()) count("test_en");
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------------------------
  local function void check();
    string          msg[$];
    od_mac_exp_t    e;
    bit [31:0]      res;
    bit [2:0]       fl;
    bit [1:0][39:0] wd;
    bit [1:0]       wused;
    od_mac_pkg::od_mac_req_t rq;
    e   = model.e2_eval();
    res = (model.e2_valid && e.gpr) ? e.res : 32'd0;
    rq  = od_mac_pkg::mac_req_from_instr(e1.valid, e1.raw, e1.rs1, e1.rs2);
    if (rq != e1.req()) begin
      msg.push_back($sformatf("mac_req_from_instr(%0d, %08h): expected %h got %h", e1.valid,
                              e1.raw, e1.req(), rq));
    end
    if (vif.acc_wr_e1_o !== model.exp_acc_wr_e1(e1)) begin
      msg.push_back($sformatf("acc_wr_e1_o: expected %b got %b", model.exp_acc_wr_e1(e1),
                              vif.acc_wr_e1_o));
    end
    if (vif.e2_valid_o !== model.e2_valid) begin
      msg.push_back($sformatf("e2_valid_o: expected %b got %b", model.e2_valid, vif.e2_valid_o));
    end
    if (vif.e2_result_o !== res) begin
      msg.push_back($sformatf("e2_result_o: expected %08h got %08h", res, vif.e2_result_o));
    end
    fl = {res == 32'd0, res[31], model.e2_valid && e.gpr && e.res_v};
    if (vif.e2_dflags_o !== fl) begin
      msg.push_back($sformatf("e2_dflags_o (z,s,v): expected %b got %b", fl, vif.e2_dflags_o));
    end
    if (vif.acc_wr_e2_o !== model.exp_acc_wr_e2()) begin
      msg.push_back($sformatf("acc_wr_e2_o: expected %b got %b", model.exp_acc_wr_e2(),
                              vif.acc_wr_e2_o));
    end
    if (vif.w_acc_we_o !== model.exp_w_we()) begin
      msg.push_back($sformatf("w_acc_we_o: expected %b got %b", model.exp_w_we(),
                              vif.w_acc_we_o));
    end
    model.exp_w_data(wd, wused);
    for (int n = 0; n < 2; n++) begin
      if (wused[n] && vif.w_acc_wdata_o[n] !== wd[n]) begin
        msg.push_back($sformatf("w_acc_wdata_o[%0d]: expected %010h got %010h", n, wd[n],
                                vif.w_acc_wdata_o[n]));
      end
    end
    if (vif.busy_o !== model.exp_busy()) begin
      msg.push_back($sformatf("busy_o: expected %b got %b", model.exp_busy(), vif.busy_o));
    end
    fl = model.exp_pr_flags(ctl.pr_idx);
    if (vif.pr_dflags_o !== fl) begin
      msg.push_back($sformatf("pr_dflags_o (z,s,v) of acc%0d: expected %b got %b", ctl.pr_idx, fl,
                              vif.pr_dflags_o));
    end
    if (model.w_valid && model.w_res.we[ctl.pr_idx]) count("pr_fwd");
    if (vif.csr_rd_rsp_o.hit !== od_mac_model::csr_hit(ctl.csr_raddr)) begin
      msg.push_back($sformatf("csr_rd_rsp_o.hit of %03h: expected %b got %b", ctl.csr_raddr,
                              od_mac_model::csr_hit(ctl.csr_raddr), vif.csr_rd_rsp_o.hit));
    end else if (od_mac_model::csr_hit(ctl.csr_raddr)) begin
      if (ctl.csr_re) count("csr_rd_hit");
      if (vif.csr_rd_rsp_o.rdata !== model.exp_csr_rdata(ctl.csr_raddr)) begin
        msg.push_back($sformatf("csr_rd_rsp_o.rdata of %03h: expected %08h got %08h",
                                ctl.csr_raddr, model.exp_csr_rdata(ctl.csr_raddr),
                                vif.csr_rd_rsp_o.rdata));
      end
    end
    if (vif.acc_v_o !== model.vflag) begin
      msg.push_back($sformatf("acc_v_o: expected %b got %b", model.vflag, vif.acc_v_o));
    end
    for (int i = 0; i < 4; i++) begin
      if (vif.ss_acc_o[i] !== model.acc[i]) begin
        msg.push_back($sformatf("ss_acc_o[%0d] (committed acc%0d): expected %010h got %010h", i, i,
                                model.acc[i], vif.ss_acc_o[i]));
      end
    end
    if (msg.size() > 0) begin
      failed = 1'b1;
      $display("FAIL seed %s cycle %0d", cfg.name, cycle);
      foreach (msg[i]) $display("     %s", msg[i]);
      context_dump();
    end
  endfunction

  local function void context_dump();
    bit [3:0][39:0] v;
    v = model.view();
    $display("     inputs: rst_n=%b e1_adv=%b e2_adv=%b w_adv=%b kill_e1=%b kill_e2=%b commit=%b",
             ctl.rst_n, ctl.e1_adv, ctl.e2_adv, ctl.w_adv, ctl.kill_e1, ctl.kill_e2, ctl.commit);
    $display("     E1: %s%s", e1.text(), (e1.valid && e1.pred_off) ? " [pred off]" : "");
    if (model.e2_valid) begin
      $display("     E2: %s%s", model.e2_ins.text(), model.e2_pred_off ? " [pred off]" : "");
    end else begin
      $display("     E2: empty");
    end
    if (model.w_valid) begin
      $display("     W:  %s we=%b", model.w_ins.text(), model.w_res.we);
    end else begin
      $display("     W:  empty");
    end
    for (int i = 0; i < 4; i++) begin
      $display("     acc%0d committed %010h V=%b, seen by E2 %010h", i, model.acc[i],
               model.vflag[i], v[i]);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------------------------
  task run();
    od_mac_ctl_t idle;
    idle       = '0;
    idle.rst_n = 1'b0;
    e1         = gen.make_other();
    ctl        = idle;
    drive(idle, e1);
    model.reset();
    repeat (3) @(posedge vif.clk_i);
    #1;
    // accumulators are not reset: take the random initial values once
    model.acc  = vif.ss_acc_o;
    ctl.rst_n  = 1'b1;
    vif.rst_ni = 1'b1;
    #2;
    check();
    while (!failed && cycle < cfg.cycles) begin
      @(posedge vif.clk_i);
      if (ctl.rst_n) begin
        edge_events(ctl, e1);
        model.step(model_ctl(ctl, e1), e1);
      end
      cycle++;
      #1;
      gen.next(model.e2_valid, model.w_valid, ctl, e1);
      drive(ctl, e1);
      if (!ctl.rst_n) begin
        if (model.exp_busy()) count("reset_busy");
        model.reset();
        last_commit = 4'd0;
      end
      #2;
      check();
      if (gen.done() && !model.exp_busy() && ctl.rst_n) break;
    end
  endtask

  function bit report();
    string ev[$];
    bit    ok;
    ok = !failed;
    if (cfg.mode == od_mac_cfg::MODE_GRID && grid_seen.num() == gen.grid_cells) begin
      count("grid_complete");
    end
    if (cfg.mode == od_mac_cfg::MODE_SWEEP && sweep_seen.num() == gen.sweep_cells) begin
      count("sweep_complete");
    end
    $display("     %s: %0d cycles, %0d MAC-class instructions committed", cfg.name, cycle,
             get("commit"));
    if (cfg.mode == od_mac_cfg::MODE_GRID) begin
      $display("     grid cells committed: %0d of %0d", grid_seen.num(), gen.grid_cells);
    end
    if (cfg.mode == od_mac_cfg::MODE_SWEEP) begin
      $display("     sweep cells committed: %0d of %0d", sweep_seen.num(), gen.sweep_cells);
    end
    if (cycle > 0) begin
      $display("     throughput: %0d committed per 1000 cycles", get("commit") * 1000 / cycle);
    end
    foreach (counts[k]) $display("     event %-16s %0d", k, counts[k]);
    if (!failed) begin
      cfg.required(ev);
      foreach (ev[i]) begin
        if (get(ev[i]) == 0) begin
          $display("FAIL seed %s: event %s never occurred", cfg.name, ev[i]);
          ok = 1'b0;
        end
      end
      if (cycle > 0 && get("commit") * 1000 / cycle < cfg.min_rate) begin
        $display("FAIL seed %s: %0d committed per 1000 cycles, %0d required", cfg.name,
                 get("commit") * 1000 / cycle, cfg.min_rate);
        ok = 1'b0;
      end
      if (get("commit") < cfg.min_commits) begin
        $display("FAIL seed %s: %0d instructions committed, %0d required", cfg.name,
                 get("commit"), cfg.min_commits);
        ok = 1'b0;
      end
    end
    return ok;
  endfunction
endclass
