// od_lb_tb: unit testbench top of the loop buffer od_loop_buffer, in the configuration that
// od_lb_tb_types_pkg selects (npu-control, or sensor-hub with +define+OD_LB_SENSOR).
// +test=NAME runs one named seed of od_lb_cfg; +list prints the test names. Prints
// "RESULT: PASS name" or "RESULT: FAIL name".
// Two instances: u_dut takes every input, u_twin the same inputs with dbg_req_i tied low, so
// that any effect of a debug read on lookups or F2 shows as a difference. Clock period 10 time
// units; inputs change one unit after the rising edge, outputs are compared two units later.
// The design's assertions are on (--assert); the properties below restate port rules of the
// loop-buffer page.
module od_lb_tb;
  import od_lb_tb_types_pkg::*;
  import od_lb_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  od_lb_if u_if (.clk_i(clk));

  od_loop_buffer #(
    .Cfg      (Cfg),
    .NumLookup(NumLookup)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (u_if.rst_ni),
    .test_en_i   (u_if.test_en_i),
    .lk_cand_i   (u_if.lk_cand_i),
    .lk_sel_i    (u_if.lk_sel_i),
    .lk_line_i   (u_if.lk_line_i),
    .lk_fire_i   (u_if.lk_fire_i),
    .lk_hit_o    (u_if.lk_hit_o),
    .lk_pair_i   (u_if.lk_pair_i),
    .lk_hit2_o   (u_if.lk_hit2_o),
    .f2_kill_i   (u_if.f2_kill_i),
    .f2_fault_i  (u_if.f2_fault_i),
    .f2_wdata_i  (u_if.f2_wdata_i),
    .f2_hit_o    (u_if.f2_hit_o),
    .f2_rdata_o  (u_if.f2_rdata_o),
    .f2_hit2_o   (u_if.f2_hit2_o),
    .f2_rdata2_o (u_if.f2_rdata2_o),
    .cm_valid_i  (u_if.cm_valid_i),
    .cm_line_i   (u_if.cm_line_i),
    .hwl_arm_i   (u_if.hwl_arm_i),
    .hwl_start_i (u_if.hwl_start_i),
    .hwl_last_i  (u_if.hwl_last_i),
    .lock_mode_i (u_if.lock_mode_i),
    .unlock_all_i(u_if.unlock_all_i),
    .inval_all_i (u_if.inval_all_i),
    .dbg_req_i   (u_if.dbg_req_i),
    .dbg_set_i   (u_if.dbg_set_i),
    .dbg_way_i   (u_if.dbg_way_i),
    .dbg_valid_o (u_if.dbg_valid_o),
    .dbg_line_o  (u_if.dbg_line_o),
    .dbg_v_o     (u_if.dbg_v_o),
    .dbg_e_o     (u_if.dbg_e_o),
    .dbg_l_o     (u_if.dbg_l_o),
    .dbg_data_o  (u_if.dbg_data_o),
    .evt_hit_o   (u_if.evt_hit_o)
  );

  // Debug outputs of the twin other than dbg_valid_o: never read
  od_pkg::line_addr_t         tw_dbg_line;
  logic                       tw_dbg_v;
  logic                       tw_dbg_e;
  logic                       tw_dbg_l;
  logic [od_pkg::FETCH_W-1:0] tw_dbg_data;

  od_loop_buffer #(
    .Cfg      (Cfg),
    .NumLookup(NumLookup)
  ) u_twin (
    .clk_i       (clk),
    .rst_ni      (u_if.rst_ni),
    .test_en_i   (u_if.test_en_i),
    .lk_cand_i   (u_if.lk_cand_i),
    .lk_sel_i    (u_if.lk_sel_i),
    .lk_line_i   (u_if.lk_line_i),
    .lk_fire_i   (u_if.lk_fire_i),
    .lk_hit_o    (u_if.tw_lk_hit_o),
    .lk_pair_i   (u_if.lk_pair_i),
    .lk_hit2_o   (u_if.tw_lk_hit2_o),
    .f2_kill_i   (u_if.f2_kill_i),
    .f2_fault_i  (u_if.f2_fault_i),
    .f2_wdata_i  (u_if.f2_wdata_i),
    .f2_hit_o    (u_if.tw_f2_hit_o),
    .f2_rdata_o  (u_if.tw_f2_rdata_o),
    .f2_hit2_o   (u_if.tw_f2_hit2_o),
    .f2_rdata2_o (u_if.tw_f2_rdata2_o),
    .cm_valid_i  (u_if.cm_valid_i),
    .cm_line_i   (u_if.cm_line_i),
    .hwl_arm_i   (u_if.hwl_arm_i),
    .hwl_start_i (u_if.hwl_start_i),
    .hwl_last_i  (u_if.hwl_last_i),
    .lock_mode_i (u_if.lock_mode_i),
    .unlock_all_i(u_if.unlock_all_i),
    .inval_all_i (u_if.inval_all_i),
    .dbg_req_i   (1'b0),
    .dbg_set_i   (u_if.dbg_set_i),
    .dbg_way_i   (u_if.dbg_way_i),
    .dbg_valid_o (u_if.tw_dbg_valid_o),
    .dbg_line_o  (tw_dbg_line),
    .dbg_v_o     (tw_dbg_v),
    .dbg_e_o     (tw_dbg_e),
    .dbg_l_o     (tw_dbg_l),
    .dbg_data_o  (tw_dbg_data),
    .evt_hit_o   (u_if.tw_evt_hit_o)
  );

  initial begin
    string     name;
    string     names[$];
    od_lb_cfg  cfg;
    od_lb_test test;
    bit        ok;
    if ($test$plusargs("list")) begin
      od_lb_cfg::names(names);
      foreach (names[i]) $display("TEST %s", names[i]);
    end else begin
      if (!$value$plusargs("test=%s", name)) name = "";
      ok  = 1'b0;
      cfg = od_lb_cfg::by_name(name);
      if (cfg == null) begin
        $display("FAIL unknown test '%s'", name);
      end else begin
        $display("     configuration %s: %0d lines, %0d ways, %0d sets, tag %0d bits", CfgName,
                 Lines, Ways, Sets, TagW);
        test = new(u_if, cfg);
        test.run();
        ok = test.report();
      end
      $display("RESULT: %s %s/%s", ok ? "PASS" : "FAIL", CfgName, name);
    end
    $finish;
  end

  // -----------------------------------------------------------------------------------------------
  // Port rules of the loop-buffer page
  // -----------------------------------------------------------------------------------------------
  // evt_hit_o = lk_fire_i & lk_hit_o
  a_evt: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.evt_hit_o == (u_if.lk_fire_i && u_if.lk_hit_o)
  ) else $error("evt_hit_o is not lk_fire_i & lk_hit_o");

  // f2_hit_o is the registered hit of the line that fired
  a_f2_hit: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.lk_fire_i |=> (u_if.f2_hit_o == $past(u_if.lk_hit_o))
  ) else $error("f2_hit_o is not the hit of the line that fired");

  a_f2_idle: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    !u_if.lk_fire_i |=> !u_if.f2_hit_o
  ) else $error("f2_hit_o without a line fired in the previous cycle");

  // the debug response is the request of the previous cycle
  a_dbg_valid: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    ##1 (u_if.dbg_valid_o == $past(u_if.dbg_req_i))
  ) else $error("dbg_valid_o is not dbg_req_i of the previous cycle");

  // only ITCM lines hit
  a_hit_itcm: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.lk_hit_o |-> ((32'({u_if.lk_line_i, 3'b000}) & ~(Cfg.itcm_bytes - 1)) == Cfg.itcm_base)
  ) else $error("lk_hit_o for a line outside the ITCM");

  // no hit without a selected candidate
  a_hit_sel: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    (u_if.lk_sel_i == '0) |-> !u_if.lk_hit_o
  ) else $error("lk_hit_o with no candidate selected");
endmodule
