// od_mac_tb: unit testbench top of the MAC unit od_mac (npu-control configuration).
// +test=NAME runs one named seed of od_mac_cfg, or model_kat (known answers of the testbench's
// own arithmetic); +list prints the test names. Prints
// "RESULT: PASS name" or "RESULT: FAIL name".
// Clock period 10 time units; inputs change one unit after the rising edge, outputs are
// compared three units after it. The design's assertions are on (--assert); the properties
// below restate port rules of the MAC unit page.
module od_mac_tb;
  import od_mac_tb_pkg::*;

  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  od_mac_if u_if (.clk_i(clk));

  od_mac #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (u_if.rst_ni),
    .test_en_i    (u_if.test_en_i),
    .e1_adv_i     (u_if.e1_adv_i),
    .e2_adv_i     (u_if.e2_adv_i),
    .w_adv_i      (u_if.w_adv_i),
    .kill_e1_i    (u_if.kill_e1_i),
    .kill_e2_i    (u_if.kill_e2_i),
    .commit_i     (u_if.commit_i),
    .e1_pred_off_i(u_if.e1_pred_off_i),
    .req_i        (u_if.req_i),
    .acc_wr_e1_o  (u_if.acc_wr_e1_o),
    .e2_valid_o   (u_if.e2_valid_o),
    .e2_result_o  (u_if.e2_result_o),
    .e2_dflags_o  (u_if.e2_dflags_o),
    .acc_wr_e2_o  (u_if.acc_wr_e2_o),
    .w_acc_we_o   (u_if.w_acc_we_o),
    .w_acc_wdata_o(u_if.w_acc_wdata_o),
    .busy_o       (u_if.busy_o),
    .pr_idx_i     (u_if.pr_idx_i),
    .pr_dflags_o  (u_if.pr_dflags_o),
    .csr_rd_req_i (u_if.csr_rd_req_i),
    .csr_rd_rsp_o (u_if.csr_rd_rsp_o),
    .csr_wr_i     (u_if.csr_wr_i),
    .acc_v_o      (u_if.acc_v_o),
    .ss_acc_o     (u_if.ss_acc_o),
    .ss_restore_i (u_if.ss_restore_i),
    .ss_acc_i     (u_if.ss_acc_i),
    .ss_v_i       (u_if.ss_v_i)
  );

  initial begin
    string       name;
    string       names[$];
    od_mac_cfg   cfg;
    od_mac_test  test;
    od_mac_kat   kat;
    bit          ok;
    if ($test$plusargs("list")) begin
      od_mac_cfg::names(names);
      $display("TEST model_kat");
      foreach (names[i]) $display("TEST %s", names[i]);
      $finish;
    end
    if (!$value$plusargs("test=%s", name)) name = "";
    ok  = 1'b0;
    cfg = od_mac_cfg::by_name(name);
    if (name == "model_kat") begin
      kat = new();
      ok  = kat.run();
    end else if (cfg == null) begin
      $display("FAIL unknown test '%s'", name);
    end else begin
      test = new(u_if, cfg);
      test.run();
      ok = test.report();
    end
    $display("RESULT: %s %s", ok ? "PASS" : "FAIL", name);
    $finish;
  end

  // -----------------------------------------------------------------------------------------------
  // Port rules of the MAC unit page
  // -----------------------------------------------------------------------------------------------
  // busy_o is registered: E2 or W holds a MAC-class instruction
  a_busy: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.e2_valid_o |-> u_if.busy_o
  ) else $error("e2_valid_o without busy_o");

  // predicated-off or empty: nothing written from E2
  a_e2_wr_needs_valid: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    !u_if.e2_valid_o |-> u_if.acc_wr_e2_o == '0
  ) else $error("acc_wr_e2_o with an empty E2");

  // W writes at most two accumulators, an even/odd pair when two
  a_w_pair: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    $countones(u_if.w_acc_we_o) == 2 |-> u_if.w_acc_we_o inside {4'b0011, 4'b1100}
  ) else $error("w_acc_we_o writes two accumulators that are not a pair");

  a_w_needs_busy: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.w_acc_we_o != '0 |-> u_if.busy_o
  ) else $error("w_acc_we_o without busy_o");
endmodule
