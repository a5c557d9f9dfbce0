// od_fpu_test: one named seed of the FPU unit testbench. Each cycle it applies the previous
// cycle's inputs to the model at the rising edge, drives the next inputs one time step later
// and, two steps after that, compares every output of od_fpu with the model: e1_hold_o,
// ds_busy_o, ds_done_o, e2_valid_o, e2_gpr_o, e2_result_o, e2_fflags_o, fpr_we_o,
// fpr_fflags_o, fpr_fwd_we_o, busy_o, frm_o, fflags_o and csr_rd_rsp_o.hit always; fpr_waddr_o
// and fpr_wdata_o with fpr_we_o, fpr_fwd_idx_o and fpr_fwd_data_o with fpr_fwd_we_o, the read
// data on a CSR hit. It also compares od_fpu_pkg::fpu_req_from_instr() with the page's request
// for every instruction, and measures the latencies from the outputs: an FPR result written in
// FW exactly FPU_LAT_FPR - 1 cycles after its last E1 cycle when no stage held it, ds_done_o
// exactly FPU_DS_CYCLES - 1 cycles after the start.
// A wrong result or flag of one instruction prints a reproduction (operation, mode, operands,
// expected and observed) and the run goes on with the model taking the observed value for
// that instruction, so that further wrong results are reported too; the seed fails. Any other
// mismatch stops the run. Before the first reset nothing is compared (random initial state).
class od_fpu_test;
  localparam int unsigned MaxDataFails = 40;

  local virtual od_fpu_if vif;
  local od_fpu_cfg        cfg;
  local od_fpu_rng        rng;
  local od_fpu_gen        gen;
  local od_fpu_model      model;
  local od_fpu_ctl_t      ctl;
  local od_fpu_instr      e1;
  local longint           cycle;
  local bit               failed;
  local bit               stop;
  local int unsigned      data_fails;
  local int unsigned      counts[string];
  local bit               prev_enter;     // an instruction entered E2 at the previous edge
  local bit               prev_ds_left;   // a divide or square root left E1 there
  local bit               prev_ds_kill;   // one was cancelled there
  local bit               prev_ds_done;   // ds_done_o of the previous cycle (observed)
  local int unsigned      lat_fpr_min;
  local int unsigned      lat_fpr_max;
  local int unsigned      lat_ds_min;
  local int unsigned      lat_ds_max;
  local int unsigned      n_fpr_we;
  local int unsigned      n_gpr;

  function new(virtual od_fpu_if vif, od_fpu_cfg cfg);
    this.vif     = vif;
    this.cfg     = cfg;
    this.rng     = new(cfg.name);
    this.gen     = new(cfg, rng);
    this.model   = new();
    cycle        = 0;
    failed       = 1'b0;
    stop         = 1'b0;
    data_fails   = 0;
    prev_enter   = 1'b0;
    prev_ds_left = 1'b0;
    prev_ds_kill = 1'b0;
    prev_ds_done = 1'b0;
    lat_fpr_min  = '1;
    lat_fpr_max  = 0;
    lat_ds_min   = '1;
    lat_ds_max   = 0;
    n_fpr_we     = 0;
    n_gpr        = 0;
    e1           = new();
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
  local function void drive(od_fpu_ctl_t c, od_fpu_instr i);
    vif.rst_ni             = c.rst_n;
    vif.test_en_i          = c.test_en;
    vif.e1_adv_i           = c.e1_adv;
    vif.e2_adv_i           = c.e2_adv;
    vif.w_adv_i            = c.w_adv;
    vif.kill_e1_i          = c.kill_e1;
    vif.kill_e2_i          = c.kill_e2;
    vif.commit_i           = c.commit;
    vif.req_i              = i.req();
    vif.csr_rd_req_i.re    = c.csr_re;
    vif.csr_rd_req_i.addr  = c.csr_raddr;
    vif.csr_wr_i.we        = c.csr_we;
    vif.csr_wr_i.addr      = c.csr_waddr;
    vif.csr_wr_i.wdata     = c.csr_wdata;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Events at a rising edge (state and inputs of the cycle before it)
  // ---------------------------------------------------------------------------------------------
  local function bit rmm_tie(od_fpu_instr i);
    int unsigned r;
    int unsigned f;
    if (!od_fpu_instr::uses_rm(i.op) || i.rm != 3'd4) return 1'b0;
    od_fpu_ref_calc(int'(i.op), 0, i.a, i.b, i.c, r, f);
    return r != i.res;
  endfunction

  local function void edge_events(od_fpu_ctl_t c, od_fpu_instr i);
    bit enter;
    bit is_ds;
    if (!c.rst_n) return;
    is_ds = i.valid && od_fpu_instr::is_ds(i.op);
    if (model.w_valid && c.w_adv && c.commit) begin
      od_fpu_instr w;
      w = model.w;
      count("commit");
      count({"op_", od_fpu_instr::op_name(w.op)});
      if (od_fpu_instr::uses_rm(w.op)) begin
        count($sformatf("rm_%s_%s", od_fpu_instr::op_name(w.op), od_fpu_instr::rm_name(w.rm)));
      end
      if (w.flags[4]) count("nv");
      if (w.flags[3]) count("dz");
      if (w.flags[2]) count("of");
      if (w.flags[1]) count("uf");
      if (w.flags[0]) count("nx");
      if (rmm_tie(w)) count("rmm_tie");
      if (!od_fpu_instr::dst_gpr(w.op) && w.res[30:23] == 8'd0 && w.res[22:0] != 0) begin
        count("sub_result");
      end
      if (c.kill_e2) count("flush_commit");
    end
    if (model.w_valid && c.w_adv && !c.commit) count("trap_w");
    if (model.w_valid && !c.w_adv) count("hold_w");
    if (model.e2_valid && c.kill_e2) count("kill_e2");
    if (model.e2_valid && !c.e2_adv && !c.kill_e2) count("hold_e2");
    if (model.e2_valid && c.e2_adv && !c.e1_adv && !c.kill_e2) count("bubble");
    if (i.valid && !is_ds && !c.e1_adv && !c.kill_e1) count("hold_e1");
    if (i.valid && c.kill_e1 && !c.kill_e2) count("kill_e1");
    enter = c.e1_adv && i.valid && !c.kill_e1;
    if (enter && !c.e2_adv) count("loose");
    if (enter && prev_enter) count("b2b");
    if (enter && od_fpu_instr::uses_rm(i.op) && i.rm_field == 3'd7) count("dyn");
    if (enter && !od_fpu_instr::uses_rm(i.op) && i.rm != 3'd0) count("rm_junk");
    prev_enter = enter;
    if (is_ds) begin
      if (c.kill_e1) begin
        count("ds_cancel");
        count($sformatf("ds_cancel_%0d", model.ds_cycle()));
      end else if (model.ds_cnt == 0) begin
        if (i.replay && prev_ds_kill) count("ds_restart");
        if (prev_ds_left) count("ds_b2b_start");
      end else if (model.ds_done() && c.e1_adv) begin
        count("ds_done");
      end else if (model.ds_done()) begin
        count("ds_done_wait");
      end
    end
    prev_ds_left = is_ds && model.ds_done() && c.e1_adv && !c.kill_e1;
    prev_ds_kill = is_ds && c.kill_e1;
    if (c.csr_we && c.csr_waddr == 12'h001) count("csr_w_fflags");
    if (c.csr_we && c.csr_waddr == 12'h002) count("csr_w_frm");
    if (c.csr_we && c.csr_waddr == 12'h003) count("csr_w_fcsr");
    if (c.test_en && !model.idle()) count("test_en");
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------------------------
  local function string repro(od_fpu_instr i, bit [31:0] res, bit [4:0] fl);
    string s;
    s = $sformatf("REPRO %s rm=%s a=%08h", od_fpu_instr::op_name(i.op),
                  od_fpu_instr::rm_name(i.rm), i.a);
    if (od_fpu_instr::reads_b(i.op)) s = {s, $sformatf(" b=%08h", i.b)};
    if (od_fpu_instr::reads_c(i.op)) s = {s, $sformatf(" c=%08h", i.c)};
    return {s, $sformatf(": expected %08h flags %05b, got %08h flags %05b", i.res, i.flags, res,
                         fl)};
  endfunction

  // A wrong result or flags of one instruction: report, take the observed value, go on
  local function void data_fail(od_fpu_instr i, bit [31:0] res, bit [4:0] fl, string where);
    failed = 1'b1;
    data_fails++;
    if (data_fails <= MaxDataFails) begin
      $display("FAIL seed %s cycle %0d: %s of #%0d", cfg.name, cycle, where, i.tag);
      $display("     %s", repro(i, res, fl));
    end
    if (data_fails == MaxDataFails) begin
      $display("FAIL seed %s: %0d wrong results, stopping", cfg.name, data_fails);
      stop = 1'b1;
    end
    i.res   = res;
    i.flags = fl;
  endfunction

  local function void check();
    string       msg[$];
    od_fpu_exp_t x;
    od_fpu_req_t rq;
    x = model.outputs(ctl, e1);
    if (ctl.rst_n && gen.cur != null) begin
      rq = fpu_req_from_instr(1'b1, e1.encode(), model.frm, e1.a, e1.b, e1.c);
      if (rq != e1.builder_req(model.frm)) begin
        msg.push_back($sformatf("fpu_req_from_instr(%08h, frm %0d): expected %h got %h",
                                e1.encode(), model.frm, e1.builder_req(model.frm), rq));
      end
    end
    // result data of one instruction (reported with a reproduction)
    if (x.e2_gpr && vif.e2_gpr_o === 1'b1 &&
        (vif.e2_result_o !== x.e2_result || vif.e2_fflags_o !== x.e2_fflags)) begin
      data_fail(model.e2, vif.e2_result_o, vif.e2_fflags_o, "e2_result_o/e2_fflags_o");
      x = model.outputs(ctl, e1);
    end
    if (x.fpr_we && vif.fpr_we_o === 1'b1 &&
        (vif.fpr_wdata_o !== x.fpr_wdata || vif.fpr_fflags_o !== x.fpr_fflags)) begin
      data_fail(model.fw, vif.fpr_wdata_o, vif.fpr_fflags_o, "fpr_wdata_o/fpr_fflags_o");
      x = model.outputs(ctl, e1);
    end
    if (vif.e1_hold_o !== x.e1_hold) begin
      msg.push_back($sformatf("e1_hold_o: expected %b got %b", x.e1_hold, vif.e1_hold_o));
    end
    if (vif.ds_busy_o !== x.ds_busy) begin
      msg.push_back($sformatf("ds_busy_o: expected %b got %b", x.ds_busy, vif.ds_busy_o));
    end
    if (vif.ds_done_o !== x.ds_done) begin
      msg.push_back($sformatf("ds_done_o: expected %b got %b", x.ds_done, vif.ds_done_o));
    end
    if (vif.e2_valid_o !== x.e2_valid) begin
      msg.push_back($sformatf("e2_valid_o: expected %b got %b", x.e2_valid, vif.e2_valid_o));
    end
    if (vif.e2_gpr_o !== x.e2_gpr) begin
      msg.push_back($sformatf("e2_gpr_o: expected %b got %b", x.e2_gpr, vif.e2_gpr_o));
    end
    if (vif.e2_result_o !== x.e2_result) begin
      msg.push_back($sformatf("e2_result_o: expected %08h got %08h", x.e2_result,
                              vif.e2_result_o));
    end
    if (vif.e2_fflags_o !== x.e2_fflags) begin
      msg.push_back($sformatf("e2_fflags_o: expected %05b got %05b", x.e2_fflags,
                              vif.e2_fflags_o));
    end
    if (vif.fpr_we_o !== x.fpr_we) begin
      msg.push_back($sformatf("fpr_we_o: expected %b got %b", x.fpr_we, vif.fpr_we_o));
    end
    if (x.fpr_we && vif.fpr_waddr_o !== x.fpr_waddr) begin
      msg.push_back($sformatf("fpr_waddr_o: expected %0d got %0d", x.fpr_waddr,
                              vif.fpr_waddr_o));
    end
    if (x.fpr_we && vif.fpr_wdata_o !== x.fpr_wdata) begin
      msg.push_back($sformatf("fpr_wdata_o: expected %08h got %08h", x.fpr_wdata,
                              vif.fpr_wdata_o));
    end
    if (vif.fpr_fflags_o !== x.fpr_fflags) begin
      msg.push_back($sformatf("fpr_fflags_o: expected %05b got %05b", x.fpr_fflags,
                              vif.fpr_fflags_o));
    end
    if (vif.fpr_fwd_we_o !== x.fwd_we) begin
      msg.push_back($sformatf("fpr_fwd_we_o: expected %b got %b", x.fwd_we, vif.fpr_fwd_we_o));
    end
    if (x.fwd_we && vif.fpr_fwd_idx_o !== x.fwd_idx) begin
      msg.push_back($sformatf("fpr_fwd_idx_o: expected %0d got %0d", x.fwd_idx,
                              vif.fpr_fwd_idx_o));
    end
    if (x.fwd_we && vif.fpr_fwd_data_o !== x.fwd_data) begin
      msg.push_back($sformatf("fpr_fwd_data_o: expected %08h got %08h", x.fwd_data,
                              vif.fpr_fwd_data_o));
    end
    if (vif.busy_o !== x.busy) begin
      msg.push_back($sformatf("busy_o: expected %b got %b", x.busy, vif.busy_o));
    end
    if (vif.frm_o !== x.frm) begin
      msg.push_back($sformatf("frm_o: expected %0d got %0d", x.frm, vif.frm_o));
    end
    if (vif.fflags_o !== x.fflags) begin
      msg.push_back($sformatf("fflags_o: expected %05b got %05b", x.fflags, vif.fflags_o));
    end
    if (vif.csr_rd_rsp_o.hit !== x.csr_hit) begin
      msg.push_back($sformatf("csr_rd_rsp_o.hit of %03h: expected %b got %b", ctl.csr_raddr,
                              x.csr_hit, vif.csr_rd_rsp_o.hit));
    end else if (x.csr_hit && vif.csr_rd_rsp_o.rdata !== x.csr_rdata) begin
      msg.push_back($sformatf("csr_rd_rsp_o.rdata of %03h: expected %08h got %08h",
                              ctl.csr_raddr, x.csr_rdata, vif.csr_rd_rsp_o.rdata));
    end
    measure(x);
    if (msg.size() > 0) begin
      failed = 1'b1;
      stop   = 1'b1;
      $display("FAIL seed %s cycle %0d", cfg.name, cycle);
      foreach (msg[i]) $display("     %s", msg[i]);
      context_dump();
    end
  endfunction

  // Latencies and throughput observed on the outputs
  local function void measure(od_fpu_exp_t x);
    int unsigned lat;
    if (!ctl.rst_n) begin
      prev_ds_done = 1'b0;
      return;
    end
    if (vif.fpr_we_o === 1'b1) n_fpr_we++;
    if (vif.e2_valid_o === 1'b1 && vif.e2_gpr_o === 1'b1) n_gpr++;
    if (x.fpr_we && vif.fpr_we_o === 1'b1 && !model.fw.held) begin
      lat = int'(cycle + 1 - model.fw.t_leave);
      if (lat < lat_fpr_min) lat_fpr_min = lat;
      if (lat > lat_fpr_max) lat_fpr_max = lat;
      count("lat_checked");
      if (lat != od_fpu_pkg::FPU_LAT_FPR) begin
        failed = 1'b1;
        $display("FAIL seed %s cycle %0d: FPR latency %0d of #%0d, page: %0d", cfg.name, cycle,
                 lat, model.fw.tag, od_fpu_pkg::FPU_LAT_FPR);
      end
    end
    if (x.e2_gpr && vif.e2_gpr_o === 1'b1 && !model.e2.held) begin
      lat = int'(cycle + 1 - model.e2.t_leave);
      count("lat_checked");
      if (lat != od_fpu_pkg::FPU_LAT_GPR) begin
        failed = 1'b1;
        $display("FAIL seed %s cycle %0d: GPR latency %0d of #%0d, page: %0d", cfg.name, cycle,
                 lat, model.e2.tag, od_fpu_pkg::FPU_LAT_GPR);
      end
    end
    if (vif.ds_done_o === 1'b1 && !prev_ds_done && model.ds_done() && model.ds_wait == 0) begin
      lat = int'(cycle - model.ds_t_start + 1);
      if (lat < lat_ds_min) lat_ds_min = lat;
      if (lat > lat_ds_max) lat_ds_max = lat;
      if (lat != od_fpu_pkg::FPU_DS_CYCLES) begin
        failed = 1'b1;
        $display("FAIL seed %s cycle %0d: divide/square root done in cycle %0d, page: %0d",
                 cfg.name, cycle, lat, od_fpu_pkg::FPU_DS_CYCLES);
      end
    end
    prev_ds_done = (vif.ds_done_o === 1'b1);
  endfunction

  local function void context_dump();
    $display("     inputs: rst_n=%b e1_adv=%b e2_adv=%b w_adv=%b kill_e1=%b kill_e2=%b commit=%b",
             ctl.rst_n, ctl.e1_adv, ctl.e2_adv, ctl.w_adv, ctl.kill_e1, ctl.kill_e2,
             ctl.commit);
    $display("     csr: re=%b raddr=%03h we=%b waddr=%03h wdata=%08h test_en=%b", ctl.csr_re,
             ctl.csr_raddr, ctl.csr_we, ctl.csr_waddr, ctl.csr_wdata, ctl.test_en);
    $display("     E1: %s", e1.text());
    $display("     divider: cycle state %0d (0 idle), waited %0d after done", model.ds_cnt,
             model.ds_wait);
    if (model.e2_valid) begin
      $display("     E2: %s -> %08h flags %05b", model.e2.text(), model.e2.res, model.e2.flags);
    end else begin
      $display("     E2: empty");
    end
    if (model.w_valid) begin
      $display("     W:  %s -> %08h flags %05b", model.w.text(), model.w.res, model.w.flags);
    end else begin
      $display("     W:  empty");
    end
    if (model.fw_valid) begin
      $display("     FW: %s -> %08h flags %05b", model.fw.text(), model.fw.res, model.fw.flags);
    end else begin
      $display("     FW: empty");
    end
    $display("     committed fflags %05b frm %0d", model.fflags, model.frm);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------------------------
  local function bit finished();
    if (cfg.mode == od_fpu_cfg::MODE_GRID) return gen.exhausted() && model.idle();
    return cycle >= longint'(cfg.cycles);
  endfunction

  task run();
    // Reset edge one step after time zero: the registers start at random values
    ctl       = '0;
    ctl.rst_n = 1'b1;
    drive(ctl, e1);
    #1;
    ctl.rst_n = 1'b0;
    drive(ctl, e1);
    model.reset();
    forever begin
      @(posedge vif.clk_i);
      edge_events(ctl, e1);
      model.clock(ctl, e1, cycle);
      gen.after_edge(ctl, cycle + 1);
      cycle++;
      #1;
      if (cycle < 3) begin
        ctl       = '0;
        ctl.rst_n = 1'b0;
        e1        = new();
      end else begin
        gen.cycle(model, cycle, ctl, e1);
      end
      drive(ctl, e1);
      if (!ctl.rst_n) begin
        if (model.known && !model.idle()) count("reset_busy");
        model.reset();
      end
      #2;
      check();
      if (stop || finished()) break;
    end
  endtask

  // Every event count, four to a line
  local function void print_events();
    string line;
    int    n;
    line = "";
    n    = 0;
    foreach (counts[ev]) begin
      line = {line, $sformatf(" %s=%0d", ev, counts[ev])};
      n++;
      if (n % 4 == 0) begin
        $display("seed %s events:%s", cfg.name, line);
        line = "";
      end
    end
    if (line != "") $display("seed %s events:%s", cfg.name, line);
  endfunction

  function bit report();
    string ev[$];
    bit    ok;
    ok = !failed;
    cfg.required(ev);
    if (!stop) begin
      foreach (ev[i]) begin
        if (get(ev[i]) == 0) begin
          $display("FAIL seed %s: event %s never occurred", cfg.name, ev[i]);
          ok = 1'b0;
        end
      end
      if (cfg.all_rm) begin
        // every rounding operation in every mode
        for (int o = 0; o < od_fpu_cfg::NumOps; o++) begin
          if (!od_fpu_instr::uses_rm(od_fpu_op_e'(o))) continue;
          for (int m = 0; m < 5; m++) begin
            string n;
            n = $sformatf("rm_%s_%s", od_fpu_instr::op_name(od_fpu_op_e'(o)),
                          od_fpu_instr::rm_name(3'(m)));
            if (get(n) == 0) begin
              $display("FAIL seed %s: %s never committed", cfg.name, n);
              ok = 1'b0;
            end
          end
        end
      end
      if (get("commit") < cfg.min_ops) begin
        $display("FAIL seed %s: %0d committed FP instructions, required %0d", cfg.name,
                 get("commit"), cfg.min_ops);
        ok = 1'b0;
      end
      if (cfg.mode == od_fpu_cfg::MODE_THRU) begin
        // one result per cycle once the pipeline is full
        if ((cfg.w_op[FOP_ADD] != 0 ? n_fpr_we : n_gpr) + 10 < cfg.cycles) begin
          $display("FAIL seed %s: %0d results in %0d cycles, page: one per cycle", cfg.name,
                   (cfg.w_op[FOP_ADD] != 0) ? n_fpr_we : n_gpr, cfg.cycles);
          ok = 1'b0;
        end
      end
    end
    $display("seed %s: %0d cycles, %0d committed FP instructions, %0d FPR writes, %0d GPR results",
             cfg.name, cycle, get("commit"), n_fpr_we, n_gpr);
    if (lat_fpr_max != 0) begin
      $display("seed %s: FPR latency (issue distance, unheld) %0d..%0d, page %0d", cfg.name,
               lat_fpr_min, lat_fpr_max, od_fpu_pkg::FPU_LAT_FPR);
    end
    if (lat_ds_max != 0) begin
      $display("seed %s: divide/square root done in cycle %0d..%0d, page %0d", cfg.name,
               lat_ds_min, lat_ds_max, od_fpu_pkg::FPU_DS_CYCLES);
    end
    print_events();
    return ok;
  endfunction
endclass
