// od_dbg_tb: top of the debug-unit testbench. The debug clock runs at 100 MHz, the core clock
// at 2.502 ns (about 400 MHz) from a random initial phase, so the phase between them drifts
// through every relation during a test. Each domain's raw reset passes od_rst_sync as in
// od_dsp_top; the debug reset is also released in the core clock. od_dbg sits between the APB
// master of the tests and the core and memory models. +test=NAME selects the test (+list
// prints the names); the verdict line is TEST PASSED or TEST FAILED.
`timescale 1ns / 1ps
module od_dbg_tb;

  import od_pkg::*;
  import od_dbg_pkg::*;
  import od_dbg_tb_cfg_pkg::*;
  import od_dbg_tb_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------------------------
  logic dbg_clk = 1'b0;
  logic clk = 1'b0;

  initial begin
    int unsigned phase_ps;
    phase_ps = $urandom_range(2499);
    #(phase_ps * 1ps);
    forever #1.251ns clk = ~clk;
  end

  initial forever #5ns dbg_clk = ~dbg_clk;

  // ---------------------------------------------------------------------------------------------
  // Interfaces, resets, design and models
  // ---------------------------------------------------------------------------------------------
  od_dbg_apb_if aif (.clk(dbg_clk));
  od_dbg_core_if cif (.clk(clk));

  logic rst_dbg_n;

  od_rst_sync u_rst_core (
      .clk_i      (clk),
      .rst_ni     (cif.rst_n),
      .test_mode_i(1'b0),
      .rst_no     (cif.rst_core_n)
  );

  od_rst_sync u_rst_dbg (
      .clk_i      (dbg_clk),
      .rst_ni     (aif.rst_n),
      .test_mode_i(1'b0),
      .rst_no     (rst_dbg_n)
  );

  od_rst_sync u_rst_dbg_core (
      .clk_i      (clk),
      .rst_ni     (aif.rst_n),
      .test_mode_i(1'b0),
      .rst_no     (cif.rst_dbg_core_n)
  );

  od_dbg #(
      .Cfg(CFG)
  ) u_dut (
      .dbg_clk_i      (dbg_clk),
      .dbg_rst_ni     (rst_dbg_n),
      .apb_req_i      (aif.req),
      .apb_rsp_o      (aif.rsp),
      .clk_i          (clk),
      .rst_ni         (cif.rst_core_n),
      .dbg_core_rst_ni(cif.rst_dbg_core_n),
      .test_mode_i    (1'b0),
      .halt_req_o     (cif.halt_req),
      .step_o         (cif.step),
      .irq_mask_o     (cif.irq_mask),
      .halted_i       (cif.halted),
      .issue_i        (cif.issue),
      .pipe_empty_i   (cif.pipe_empty),
      .d_valid_i      (cif.d_valid),
      .d_pc_i         (cif.d_pc),
      .issue_block_o  (cif.issue_block),
      .e2_acc_i       (cif.e2_acc),
      .wp_hit_o       (cif.wp_hit),
      .wp_commit_i    (cif.wp_commit),
      .ebreak_halt_o  (),
      .ebreak_i       (1'b0),
      .gpr_req_o      (cif.gpr_req),
      .gpr_rsp_i      (cif.gpr_rsp),
      .fpr_req_o      (cif.fpr_req),
      .fpr_rsp_i      (cif.fpr_rsp),
      .csr_rd_req_o   (cif.csr_rd_req),
      .csr_rd_we_o    (cif.csr_rd_we),
      .csr_rdata_i    (cif.csr_rdata),
      .csr_illegal_i  (cif.csr_illegal),
      .csr_wr_o       (cif.csr_wr),
      .dpc_i          (cif.dpc),
      .dpc_wr_o       (cif.dpc_wr),
      .itcm_req_o     (cif.itcm_req),
      .itcm_gnt_i     (cif.itcm_gnt),
      .itcm_rsp_i     (cif.itcm_rsp),
      .xdtcm_req_o    (cif.xdtcm_req),
      .xdtcm_gnt_i    (cif.xdtcm_gnt),
      .xdtcm_rsp_i    (cif.xdtcm_rsp),
      .ydtcm_req_o    (cif.ydtcm_req),
      .ydtcm_gnt_i    (cif.ydtcm_gnt),
      .ydtcm_rsp_i    (cif.ydtcm_rsp),
      .lb_inval_o     (cif.lb_inval),
      .biu_req_o      (cif.biu_req),
      .biu_gnt_i      (cif.biu_gnt),
      .biu_rsp_i      (cif.biu_rsp),
      .lb_req_o       (cif.lb_req),
      .lb_set_o       (cif.lb_set),
      .lb_way_o       (cif.lb_way),
      .lb_valid_i     (cif.lb_valid),
      .lb_line_i      (cif.lb_line),
      .lb_v_i         (cif.lb_v),
      .lb_e_i         (cif.lb_e),
      .lb_l_i         (cif.lb_l),
      .lb_data_i      (cif.lb_data),
      // The instruction cache window is not part of this bench: no read is answered
      .ic_rd_o        (),
      .ic_rd_i        ('0)
  );

  od_dbg_core_model u_core_model (.cif(cif));
  od_dbg_mem_model u_mem_model (.cif(cif));

  // ---------------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------------
  initial begin
    string      name;
    od_dbg_env  env;
    od_dbg_test t;
    if ($test$plusargs("list")) begin
      foreach (TEST_NAMES[i]) $display("TEST %s", TEST_NAMES[i]);
      $finish;
    end
    if (!$value$plusargs("test=%s", name)) name = "regs";
    // The resets fall after time zero, so every flop sees the asynchronous reset edge
    aif.rst_n = 1'b1;
    cif.rst_n = 1'b1;
    #0.5ns;
    aif.rst_n           = 1'b0;
    cif.rst_n           = 1'b0;
    cif.log_n           = 0;
    cif.wp_commits      = 0;
    cif.issue_cnt       = 0;
    cif.model_errors    = 0;
    cif.itcm_wr_grants  = 0;
    cif.lb_inval_pulses = 0;
    cif.lb_reads        = 0;
    cif.lp_count        = 0;
    for (int i = 0; i < 32; i++) cif.fpr[i] = '0;
    env = new(cif, aif);
    env.apb.drive_idle();
    env.prog_spin();
    // Power-on: both resets low; the debug side leaves reset first, then the core
    repeat (6) @(posedge dbg_clk);
    aif.rst_n = 1'b1;
    repeat (3) @(posedge dbg_clk);
    cif.rst_n = 1'b1;
    repeat (20) @(posedge clk);
    t = create_test(name, env);
    if (t == null) begin
      $display("TEST FAILED: unknown test %s", name);
      $finish;
    end
    $display("TEST %s (%s)", name, CFG.num_breakpoints == 4 ? "npu-control" : "sensor-hub");
    t.run();
    env.dbg_cycles(20);
    $display("  checks %0d, failures %0d, model errors %0d, instructions issued %0d",
             od_dbg_log::checks, od_dbg_log::errors, cif.model_errors, cif.issue_cnt);
    if ((od_dbg_log::errors == 0) && (cif.model_errors == 0) && (od_dbg_log::checks > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Watchdog: no test runs longer than this
  initial begin
    #20ms;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
