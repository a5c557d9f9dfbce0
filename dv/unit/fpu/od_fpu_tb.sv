// od_fpu_tb: unit testbench top of the floating-point unit od_fpu (npu-control configuration,
// default type parameters). +test=NAME runs one named seed of od_fpu_cfg, or model_kat (known
// answers of the testbench's reference arithmetic); +list prints the test names. Prints
// "RESULT: PASS name" or "RESULT: FAIL name".
// Clock period 10 time units; inputs change one unit after the rising edge, outputs are
// compared three units after it. The design's assertions are on (--assert); the properties
// below restate port rules of the floating-point unit page.
module od_fpu_tb;
  import od_fpu_tb_pkg::*;

  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  od_fpu_if u_if (.clk_i(clk));

  od_fpu #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (u_if.rst_ni),
    .test_en_i     (u_if.test_en_i),
    .e1_adv_i      (u_if.e1_adv_i),
    .e2_adv_i      (u_if.e2_adv_i),
    .w_adv_i       (u_if.w_adv_i),
    .kill_e1_i     (u_if.kill_e1_i),
    .kill_e2_i     (u_if.kill_e2_i),
    .commit_i      (u_if.commit_i),
    .pred_off_i    (1'b0),  // the bench runs F instructions only (never predicated)
    .req_i         (u_if.req_i),
    .e1_hold_o     (u_if.e1_hold_o),
    .ds_busy_o     (u_if.ds_busy_o),
    .ds_done_o     (u_if.ds_done_o),
    .e2_valid_o    (u_if.e2_valid_o),
    .e2_gpr_o      (u_if.e2_gpr_o),
    .e2_result_o   (u_if.e2_result_o),
    .e2_fflags_o   (u_if.e2_fflags_o),
    .fpr_we_o      (u_if.fpr_we_o),
    .fpr_waddr_o   (u_if.fpr_waddr_o),
    .fpr_wdata_o   (u_if.fpr_wdata_o),
    .fpr_fflags_o  (u_if.fpr_fflags_o),
    .fpr_fwd_we_o  (u_if.fpr_fwd_we_o),
    .fpr_fwd_idx_o (u_if.fpr_fwd_idx_o),
    .fpr_fwd_data_o(u_if.fpr_fwd_data_o),
    .busy_o        (u_if.busy_o),
    .frm_o         (u_if.frm_o),
    .fflags_o      (u_if.fflags_o),
    .csr_rd_req_i  (u_if.csr_rd_req_i),
    .csr_rd_rsp_o  (u_if.csr_rd_rsp_o),
    .csr_wr_i      (u_if.csr_wr_i)
  );

  initial begin
    string      name;
    string      names[$];
    od_fpu_cfg  cfg;
    od_fpu_test test;
    od_fpu_kat  kat;
    bit         ok;
    if ($test$plusargs("list")) begin
      od_fpu_cfg::names(names);
      $display("TEST model_kat");
      foreach (names[i]) $display("TEST %s", names[i]);
      $finish;
    end
    if (!$value$plusargs("test=%s", name)) name = "";
    ok  = 1'b0;
    cfg = od_fpu_cfg::by_name(name);
    if (name == "model_kat") begin
      kat = new();
      ok  = kat.run();
    end else if (cfg == null) begin
      $display("FAIL unknown test '%s'", name);
    end else if (od_fpu_ref_host_check() != 0) begin
      $display("FAIL the host arithmetic is unfit as the reference (check %0d)",
               od_fpu_ref_host_check());
    end else begin
      test = new(u_if, cfg);
      test.run();
      ok = test.report();
    end
    $display("RESULT: %s %s", ok ? "PASS" : "FAIL", name);
    $finish;
  end

  // -----------------------------------------------------------------------------------------------
  // Port rules of the floating-point unit page
  // -----------------------------------------------------------------------------------------------
  // busy_o: E2, W or FW holds an FP instruction or a divide or square root runs
  a_busy_e2: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    (u_if.e2_valid_o || u_if.fpr_we_o || u_if.ds_busy_o) |-> u_if.busy_o
  ) else $error("e2_valid_o, fpr_we_o or ds_busy_o without busy_o");

  // a GPR result only from a valid E2
  a_gpr_needs_valid: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.e2_gpr_o |-> u_if.e2_valid_o
  ) else $error("e2_gpr_o with an empty E2");

  // done implies busy; FW valid for one cycle per committed instruction follows from the model
  a_done_needs_busy: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.ds_done_o |-> u_if.ds_busy_o
  ) else $error("ds_done_o without ds_busy_o");

  // the forwarding copy is the previous cycle's FPR write
  a_fwd_copy: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.fpr_we_o |=> (u_if.fpr_fwd_we_o && u_if.fpr_fwd_idx_o == $past(u_if.fpr_waddr_o) &&
                       u_if.fpr_fwd_data_o == $past(u_if.fpr_wdata_o))
  ) else $error("fpr_fwd_* is not the previous cycle's FPR write");
endmodule
