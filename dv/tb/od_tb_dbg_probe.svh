// od_tb_dbg_probe.svh: the debug probes of the top-level test bench, included in tb_top. Read
// only. They connect every output of the debug unit into the core clock domain where its
// receiver takes it (doc/debug.rst, od_dbg_core ports; doc/interfaces.rst): the run-control,
// EBREAK, interrupt-mask, issue-block, watchpoint, register and loop-buffer ports of od_core,
// the debug requests of the three TCM arbiters and of the BIU, and the run commands of the
// access port at od_dbg_run; the configuration write enable of od_dbg_exec (the flop that
// performs a decided write at the end of the next cycle) and the configuration as od_dbg_run
// takes it (halt on reset, breakpoints, watchpoint addresses, masks and controls; doc/debug.rst,
// Resets); and the core's reset after its synchronizer (od_dsp_top rst_core_n,
// doc/integration.rst, Clocks and resets), for the reset-crossing checker od_dbg_rdc_checker;
// and the start of an operation of od_dbg_exec (doc/debug.rst, Resets), for the debug-reset
// sweeps. A struct or array is carried as its bits, zero-extended to its probe's width.
  localparam int unsigned DbgProbeBits[7] = '{
      $bits(od_tcm_pkg::od_itcm_req_t),
      $bits(od_tcm_pkg::od_dtcm_req_t),
      $bits(od_dbg_pkg::od_dbg_biu_req_t),
      $bits(od_dbg_pkg::od_dbg_rf_req_t),
      $bits(od_pkg::od_csr_rd_req_t),
      $bits(od_pkg::od_csr_wr_t),
      $bits(od_dbg_pkg::od_dbg_pc_wr_t)
  };
  for (genvar i = 0; i < 7; i++) begin : g_dbg_probe_w
    if (DbgProbeBits[i] > tb_if.DbgProbeW) begin : g_too_wide
      $error("od_tb_dbg_probe: a probed struct is wider than od_tb_if.DbgProbeW");
    end
  end
  if (Cfg.num_watchpoints > 4) begin : g_wp_probe_w
    $error("od_tb_dbg_probe: more watchpoints than od_tb_if.dbg_core_wp_hit has bits");
  end
  if ((32 * Cfg.num_breakpoints > tb_if.DbgProbeW) ||
      (32 * Cfg.num_watchpoints > tb_if.DbgProbeW)) begin : g_cfg_probe_w
    $error("od_tb_dbg_probe: more breakpoints or watchpoints than the configuration probes hold");
  end

  assign tb_if.dbg_core_halt_req    = dut.u_core.dbg_halt_req_i;
  assign tb_if.dbg_core_ebreak_halt = dut.u_core.dbg_ebreak_halt_i;
  assign tb_if.dbg_core_irq_mask    = dut.u_core.dbg_irq_mask_i;
  assign tb_if.dbg_core_issue_block = dut.u_core.dbg_issue_block_i;
  assign tb_if.dbg_core_wp_hit      = 4'(dut.u_core.dbg_wp_hit_i);
  assign tb_if.dbg_core_gpr_req     = 128'(dut.u_core.dbg_gpr_req_i);
  assign tb_if.dbg_core_fpr_req     = 128'(dut.u_core.dbg_fpr_req_i);
  assign tb_if.dbg_core_csr_rd_req  = 128'(dut.u_core.dbg_csr_rd_req_i);
  assign tb_if.dbg_core_csr_rd_we   = dut.u_core.dbg_csr_rd_we_i;
  assign tb_if.dbg_core_csr_wr      = 128'(dut.u_core.dbg_csr_wr_i);
  assign tb_if.dbg_core_dpc_wr      = 128'(dut.u_core.dbg_dpc_wr_i);
  assign tb_if.dbg_core_lb_rd       = 128'({dut.u_core.dbg_lb_req_i, dut.u_core.dbg_lb_set_i,
                                            dut.u_core.dbg_lb_way_i});
  assign tb_if.dbg_core_lb_inval    = dut.u_core.dbg_lb_inval_i;
  assign tb_if.dbg_itcm_req         = 128'(dut.u_itcm_arb.dbg_req_i);
  assign tb_if.dbg_xdtcm_req        = 128'(dut.u_xdtcm_arb.dbg_req_i);
  assign tb_if.dbg_xdtcm_gnt        = dut.u_xdtcm_arb.dbg_gnt_o;
  assign tb_if.dbg_ydtcm_req        = 128'(dut.u_ydtcm_arb.dbg_req_i);
  assign tb_if.dbg_biu_req          = 128'(dut.u_biu.dbg_req_i);
  assign tb_if.dbg_run_cmd          = {dut.u_dbg.u_core.u_run.cmd_halt_i,
                                       dut.u_dbg.u_core.u_run.cmd_resume_i,
                                       dut.u_dbg.u_core.u_run.cmd_step_i};
  assign tb_if.dbg_cfg_wr           = dut.u_dbg.u_core.u_exec.cfg_wr_q;
  assign tb_if.dbg_run_hor          = dut.u_dbg.u_core.u_run.halt_on_reset_i;
  assign tb_if.dbg_run_bp           = 128'(dut.u_dbg.u_core.u_run.bp_i);
  assign tb_if.dbg_run_wp_addr      = 128'(dut.u_dbg.u_core.u_run.wp_addr_i);
  assign tb_if.dbg_run_wp_mask      = 128'(dut.u_dbg.u_core.u_run.wp_mask_i);
  assign tb_if.dbg_run_wp_ctrl      = 8'(dut.u_dbg.u_core.u_run.wp_ctrl_i);
  assign tb_if.core_rst_n           = dut.rst_core_n;
  assign tb_if.dbg_exec_op_start    = dut.u_dbg.u_core.u_op_hs.src_busy_o;
