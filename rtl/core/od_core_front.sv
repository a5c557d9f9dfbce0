// od_core_front: F1, F2 and D of the pipeline. od_core_fe (od_fetch F1/F2, od_loop_buffer,
// od_hwloop) and the align unit od_align feed bundles of two instructions to the D stage
// od_core_id (decode, issue, scoreboards, GPR and FPR files); the rebuild marks of the
// fetch-side loop state are taken here from the E2 and W records.
// Latency: as its units: the bundle is registered in od_align; the issued records leave D into
// od_core_exec's D/E1 register. A registered redirect (trap or branch) empties the align unit in
// the next cycle and rebuilds od_hwloop's fetch-side state.
// Handshakes: ITCM fetch and BIU line-request ports as in doc/fetch.rst; D issues only into an E1
// that advances (the stage holds of od_core).
module od_core_front
  import od_pkg::*;
  import od_core_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type itcm_fetch_req_t = od_pkg::od_itcm_fetch_req_t,
    parameter type itcm_fetch_rsp_t = od_pkg::od_itcm_fetch_rsp_t,
    parameter type line_req_t = od_pkg::od_line_req_t,
    parameter type line_rsp_t = od_pkg::od_line_rsp_t,
    parameter type dbg_rf_req_t = od_dbg_pkg::od_dbg_rf_req_t,
    localparam int unsigned LbSets = Cfg.lb_lines / Cfg.lb_ways,
    localparam int unsigned LbIdxPW = ($clog2(LbSets) > 0) ? $clog2(LbSets) : 1,
    localparam int unsigned LbWayPW = ($clog2(Cfg.lb_ways) > 0) ? $clog2(Cfg.lb_ways) : 1
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test: clock gates on
    // Front end (od_core_fe): F1, F2, loop buffer, hardware loops
    input logic [31:0] boot_addr_i,  // first fetch address
    input od_redirect_t redirect_trap_i,  // od_trap (registered)
    input od_redirect_t redirect_br_i,  // E1 (registered)
    input od_bp_update_t bp_update_w_i,  // resolution
    input od_bp_update_t bp_update_br_i,  // resolution
    input logic static_pred_i,  // odcfg[0]
    output itcm_fetch_req_t itcm_fetch_req_o,  // F1 line request
    input itcm_fetch_rsp_t itcm_fetch_rsp_i,  // grant and line data
    output line_req_t line_req_o,  // F1 line request
    input logic line_req_ready_i,  // request taken
    input line_rsp_t line_rsp_i,  // in-order response
    // Instruction cache (od_icache): class registers, cached line requests
    input logic ic_en_i,  // odicctl.EN
    input od_icache_pkg::od_ic_nc_t ic_nc_i,  // non-cacheable window
    output od_pkg::od_ic_req_t ic_req_o,  // F1 request of a cached line
    input logic ic_req_ready_i,  // request taken
    input od_pkg::od_ic_rsp_t ic_rsp_i,  // in-order response
    output logic ic_kill_o,  // earlier cached requests are discarded
    output logic vec_done_o,  // vector word read
    output logic vec_valid_o,  // handler redirect
    output word_t vec_pc_o,  // handler address
    input logic [1:0] priv_i,  // current privilege (od_csr)
    output line_addr_t pmp_fetch_line_o,  // F1 line address
    output logic [1:0] pmp_fetch_priv_o,  // privilege of the F1 fetch
    input logic [1:0] pmp_fetch_allow_i,  // [k]: bytes 4k..4k+3 may be executed
    input word_t [NUM_SLOT-1:0] hw_e2_end_pc_i,  // E2 pc + length
    input logic hw_w_load_i,  // E2/W register loads
    input logic [NUM_SLOT-1:0] hw_commit_i,  // leaves W committed
    input logic [NUM_SLOT-1:0] hw_taken_i,  // taken transfer
    input logic [NUM_SLOT-1:0][NUM_HWLOOP-1:0] hw_mark_i,  // loop marks
    input logic e1_lp_wr_i,  // setup leaves E1
    input logic e1_lp_lid_i,  // its loop
    input word_t e1_lp_start_i,  // pc + 4
    input word_t e1_lp_last_i,  // pc + offset - 2
    input word_t e1_lp_count_i,  // count
    input logic flush_i,  // E2 discarded
    input logic hw_lp_valid_i,  // LPSETUP commits
    input logic hw_lp_lid_i,  // its loop
    input word_t hw_lp_end_i,  // its end
    input word_t hw_lp_count_i,  // its count
    input logic hw_lbctl_valid_i,  // LBCTL commits
    input logic [1:0] hw_lbctl_op_i,  // its operation
    output word_t [NUM_SLOT-1:0] hw_next_pc_o,  // next PC unless taken
    output logic hw_kill_young_o,  // the older refetches
    output od_redirect_t hw_redirect_o,  // loop refetch
    input od_csr_rd_req_t csr_rd_req_i,  // E1 read
    output od_csr_rd_rsp_t csr_loop_rsp_o,  // hit and data
    input od_csr_wr_t csr_wr_i,  // W write
    output word_t [NUM_HWLOOP-1:0] ctx_lp_start_o,  // loop start
    output word_t [NUM_HWLOOP-1:0] ctx_lp_end_o,  // loop end
    output word_t [NUM_HWLOOP-1:0] ctx_lp_count_o,  // remaining iterations
    output logic ctx_lb_lock_o,  // lock mode
    input logic ctx_restore_i,  // load the context
    // the front end restores the loop fields of the context only
    /* verilator lint_off UNUSEDSIGNAL */
    input od_ss_ctx_t ctx_rst_i,  // loop start
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ctx_clear_i,  // counts, lock to 0
    input logic dbg_lb_inval_i,  // an ITCM write (debug, AXI slave) was granted last cycle
    input logic dbg_lb_req_i,  // read one line (debug read port)
    input logic [LbIdxPW-1:0] dbg_lb_set_i,  // its set
    input logic [LbWayPW-1:0] dbg_lb_way_i,  // its way
    output logic dbg_lb_valid_o,  // response of last cycle's read
    output od_pkg::line_addr_t dbg_lb_line_o,  // line address held
    output logic dbg_lb_v_o,  // valid bit
    output logic dbg_lb_e_o,  // executed bit
    output logic dbg_lb_l_o,  // lock bit
    output logic [63:0] dbg_lb_data_o,  // line data
    output logic itcm_read_o,  // ITCM bank read
    output logic lb_hit_evt_o,  // loop-buffer hit
    output logic fencei_commit_o,  // a FENCE.I commits (instruction cache invalidation)
    // Align unit (od_align)
    output od_bundle_t bundle_o,  // two oldest instructions, [0] older
    // E2 and W records and the W hold (loop-state rebuild marks)
    input logic [NUM_SLOT-1:0] e2_valid_i,  // E2 slot valid
    input od_e2_rec_t [NUM_SLOT-1:0] e2_rec_i,  // E2 records
    input logic [NUM_SLOT-1:0] w_valid_i,  // W slot valid
    input od_w_rec_t [NUM_SLOT-1:0] w_rec_i,  // W records
    input logic stall_w_i,  // W held
    // D stage (od_core_id)
    input logic fs_off_i,  // mstatus.FS is Off
    input logic [2:0] frm_i,  // committed frm
    input logic stall_e1_i,  // E1 keeps its contents
    input logic stall_e2_i,  // E2 keeps its contents
    input logic mispredict_i,  // the bundle issuing
    input logic lp_kill_i,  // the bundle issuing
    input logic irq_kill_i,  // the bundle issuing
    input logic issue_hold_i,  // interrupt entry: no issue
    input logic [1:0] dbg_issue_block_i,  // the position may not issue (late)
    input logic pipe_empty_i,  // E1, E2, W are empty
    input logic serial_busy_i,  // serializing in flight
    input logic [NUM_SLOT-1:0] e1_wr_ok_i,  // E1 slot writes (late)
    input logic [NUM_SLOT-1:0] e1_kill_i,  // E1 slot is discarded
    input logic [2:0] rf_we_i,  // slot 0, slot 1, rd_y
    input reg_idx_t [2:0] rf_waddr_i,  // register
    input word_t [2:0] rf_wdata_i,  // value
    input logic fl_we_i,  // FLW commits
    input reg_idx_t fl_waddr_i,  // its FPR
    input word_t fl_wdata_i,  // its data (W register)
    input logic fpr_we_i,  // FPU FW write
    input reg_idx_t fpr_waddr_i,  // its FPR (registered)
    input word_t fpr_wdata_i,  // its value (late)
    input logic dbg_halted_i,  // halted: port 0 takes the debug index
    // the debug read port takes the index; od_core_cs takes the write
    /* verilator lint_off UNUSEDSIGNAL */
    input dbg_rf_req_t dbg_gpr_req_i,  // GPR read or write
    /* verilator lint_on UNUSEDSIGNAL */
    output word_t dbg_gpr_rdata_o,  // its value
    // the debug read port takes the index; od_core_cs takes the write
    /* verilator lint_off UNUSEDSIGNAL */
    input dbg_rf_req_t dbg_fpr_req_i,  // FPR read or write
    /* verilator lint_on UNUSEDSIGNAL */
    output word_t dbg_fpr_rdata_o,  // its value
    output logic [NUM_SLOT-1:0] d_valid_o,  // slot issues (not killed)
    output logic d_swap_o,  // slot 0 takes position 1
    output od_e1_rec_t [NUM_SLOT-1:0] d_pos_o,  // record per bundle position
    output od_fp_e1_t [NUM_SLOT-1:0] d_fp_o,  // FPR operands per slot
    output logic ev_dual_o,  // two instructions issue
    output logic ev_stall_o  // D interlock cycle
);

  import od_isa_pkg::*;
  import od_mac_pkg::od_mac_req_t;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_core_front: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Signals between the units
  // -----------------------------------------------------------------------------------------------
  logic                                      fl_valid;
  line_addr_t                                fl_addr;
  logic       [         1:0]                 fl_start;
  logic       [         1:0]                 fl_end;
  logic       [ FETCH_W-1:0]                 fl_data;
  logic       [         1:0]                 fl_fault;
  logic                                      fl_taken;
  logic       [        31:0]                 fl_target;
  logic       [         1:0]                 fl_loop_end;
  logic                                      fl2_valid;
  logic       [ FETCH_W-1:0]                 fl2_data;
  logic       [         1:0]                 fl2_fault;
  logic       [         2:0]                 fq_count;
  logic       [         3:0][NUM_HWLOOP-1:0] rb_marks;
  logic                                      fencei_commit;
  line_addr_t [NUM_SLOT-1:0]                 hw_commit_line;
  logic                                      e2_lp_valid;
  logic                                      e2_lp_lid;
  logic       [         1:0]                 consume;

  od_core_fe #(
      .Cfg             (Cfg),
      .itcm_fetch_req_t(itcm_fetch_req_t),
      .itcm_fetch_rsp_t(itcm_fetch_rsp_t),
      .line_req_t      (line_req_t),
      .line_rsp_t      (line_rsp_t)
  ) u_fe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_mode_i     (test_mode_i),
      .boot_addr_i     (boot_addr_i),
      .redirect_trap_i (redirect_trap_i),
      .redirect_br_i   (redirect_br_i),
      .bp_update_i     (bp_update_w_i.valid ? bp_update_w_i : bp_update_br_i),
      .static_pred_i   (static_pred_i),
      .itcm_fetch_req_o(itcm_fetch_req_o),
      .itcm_fetch_rsp_i(itcm_fetch_rsp_i),
      .line_req_o      (line_req_o),
      .line_req_ready_i(line_req_ready_i),
      .line_rsp_i      (line_rsp_i),
      .ic_en_i         (ic_en_i),
      .ic_nc_i         (ic_nc_i),
      .ic_req_o        (ic_req_o),
      .ic_req_ready_i  (ic_req_ready_i),
      .ic_rsp_i        (ic_rsp_i),
      .ic_kill_o       (ic_kill_o),
      .fl_valid_o      (fl_valid),
      .fl_addr_o       (fl_addr),
      .fl_start_o      (fl_start),
      .fl_end_o        (fl_end),
      .fl_data_o       (fl_data),
      .fl_fault_o      (fl_fault),
      .fl_taken_o      (fl_taken),
      .fl_target_o     (fl_target),
      .fl_loop_end_o   (fl_loop_end),
      .fl2_valid_o     (fl2_valid),
      .fl2_data_o      (fl2_data),
      .fl2_fault_o     (fl2_fault),
      .fq_count_i      (fq_count),
      .vec_done_o      (vec_done_o),
      .vec_valid_o     (vec_valid_o),
      .vec_pc_o        (vec_pc_o),
      .priv_i          (priv_i),
      .pmp_line_o      (pmp_fetch_line_o),
      .pmp_priv_o      (pmp_fetch_priv_o),
      .pmp_allow_i     (pmp_fetch_allow_i),
      .rb_marks_i      (rb_marks),
      .fencei_commit_i (fencei_commit),
      .hw_e2_end_pc_i  (hw_e2_end_pc_i),
      .hw_w_load_i     (hw_w_load_i),
      .hw_commit_i     (hw_commit_i),
      .hw_commit_line_i(hw_commit_line),
      .hw_taken_i      (hw_taken_i),
      .hw_mark_i       (hw_mark_i),
      .hw_e1_lp_wr_i   (e1_lp_wr_i),
      .hw_e1_lp_lid_i  (e1_lp_lid_i),
      .hw_e1_lp_start_i(e1_lp_start_i),
      .hw_e1_lp_last_i (e1_lp_last_i),
      .hw_e1_lp_count_i(e1_lp_count_i),
      .hw_e2_lp_valid_i(e2_lp_valid),
      .hw_e2_lp_lid_i  (e2_lp_lid),
      .hw_e2_flush_i   (flush_i),
      .hw_lp_valid_i   (hw_lp_valid_i),
      .hw_lp_lid_i     (hw_lp_lid_i),
      .hw_lp_end_i     (hw_lp_end_i),
      .hw_lp_count_i   (hw_lp_count_i),
      .hw_lbctl_valid_i(hw_lbctl_valid_i),
      .hw_lbctl_op_i   (hw_lbctl_op_i),
      .hw_next_pc_o    (hw_next_pc_o),
      .hw_kill_young_o (hw_kill_young_o),
      .hw_redirect_o   (hw_redirect_o),
      .csr_rd_req_i    (csr_rd_req_i),
      .csr_rd_rsp_o    (csr_loop_rsp_o),
      .csr_wr_i        (csr_wr_i),
      .ss_start_o      (ctx_lp_start_o),
      .ss_end_o        (ctx_lp_end_o),
      .ss_count_o      (ctx_lp_count_o),
      .ss_lock_o       (ctx_lb_lock_o),
      .ss_restore_i    (ctx_restore_i),
      .ss_start_i      (ctx_rst_i.lp_start),
      .ss_end_i        (ctx_rst_i.lp_end),
      .ss_count_i      (ctx_rst_i.lp_count),
      .ss_lock_i       (ctx_rst_i.lb_lock),
      .ss_clear_i      (ctx_clear_i),
      .dbg_lb_inval_i  (dbg_lb_inval_i),
      .dbg_lb_req_i    (dbg_lb_req_i),
      .dbg_lb_set_i    (dbg_lb_set_i),
      .dbg_lb_way_i    (dbg_lb_way_i),
      .dbg_lb_valid_o  (dbg_lb_valid_o),
      .dbg_lb_line_o   (dbg_lb_line_o),
      .dbg_lb_v_o      (dbg_lb_v_o),
      .dbg_lb_e_o      (dbg_lb_e_o),
      .dbg_lb_l_o      (dbg_lb_l_o),
      .dbg_lb_data_o   (dbg_lb_data_o),
      .itcm_read_o     (itcm_read_o),
      .lb_hit_o        (lb_hit_evt_o)
  );

  // The align unit is emptied by the registered redirects; the handler redirect of a vector read
  // finds it empty (the vector line is not written to the queue).
  od_align #(
      .Cfg(Cfg)
  ) u_align (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fl_valid_i   (fl_valid),
      .fl_addr_i    (fl_addr),
      .fl_start_i   (fl_start),
      .fl_end_i     (fl_end),
      .fl_data_i    (fl_data),
      .fl_fault_i   (fl_fault),
      .fl_taken_i   (fl_taken),
      .fl_target_i  (fl_target),
      .fl_loop_end_i(fl_loop_end),
      .fl2_valid_i  (fl2_valid),
      .fl2_data_i   (fl2_data),
      .fl2_fault_i  (fl2_fault),
      .fq_count_o   (fq_count),
      .flush_i      (redirect_trap_i.valid || redirect_br_i.valid),
      .bundle_o     (bundle_o),
      .consume_i    (consume)
  );

  // Rebuild of the fetch-side loop state when a registered redirect reaches F1: the marks of
  // the E2 and W instructions that survive this cycle (not flushed from W, and for W not leaving
  // it; W is only held by a WFI).
  logic e2_old_s;  // slot of the older E2 instruction
  logic w_old_s;  // slot of the older W instruction

  assign e2_old_s = e2_valid_i[1] && e2_rec_i[1].older;
  assign w_old_s  = w_valid_i[1] && w_rec_i[1].ins.older;

  always_comb begin : p_rb_marks
    rb_marks[0] = (e2_valid_i[e2_old_s] && !flush_i) ? e2_rec_i[e2_old_s].loop_end : '0;
    rb_marks[1] = (e2_valid_i[!e2_old_s] && !flush_i) ? e2_rec_i[!e2_old_s].loop_end : '0;
    rb_marks[2] = (w_valid_i[w_old_s] && !flush_i && stall_w_i) ?
                  w_rec_i[w_old_s].ins.loop_end : '0;
    rb_marks[3] = (w_valid_i[!w_old_s] && !flush_i && stall_w_i) ?
                  w_rec_i[!w_old_s].ins.loop_end : '0;
  end

  // Loop setups in E2 (slot 0 only, issued alone): their fetch-side copy stays until they commit
  assign e2_lp_valid       = e2_valid_i[0] && e2_rec_i[0].lp_valid;
  assign e2_lp_lid         = e2_rec_i[0].lp_lid;

  // lines of the W instructions in age order, for the loop buffer's lock at commit
  assign hw_commit_line[0] = w_rec_i[w_old_s].ins.pc[31:3];
  assign hw_commit_line[1] = w_rec_i[!w_old_s].ins.pc[31:3];

  // a committing FENCE.I (serializing, so the older W instruction) invalidates the loop buffer
  assign fencei_commit     = hw_commit_i[0] && w_rec_i[w_old_s].ins.fencei;
  assign fencei_commit_o   = fencei_commit;

  // -----------------------------------------------------------------------------------------------
  // D stage
  // -----------------------------------------------------------------------------------------------
  od_core_id #(
      .Cfg(Cfg)
  ) u_id (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bundle_i       (bundle_o),
      .consume_o      (consume),
      .umode_i        (priv_i == 2'b00),
      .fs_off_i       (fs_off_i),
      .frm_i          (frm_i),
      .e1_hold_i      (stall_e1_i),
      .e2_hold_i      (stall_e2_i),
      .w_hold_i       (stall_w_i),
      .flush_i        (flush_i),
      .iss_kill_i     (flush_i || mispredict_i || lp_kill_i || irq_kill_i),
      .issue_hold_i   (issue_hold_i),
      .d_block_i      (dbg_issue_block_i),
      .pipe_empty_i   (pipe_empty_i),
      .serial_busy_i  (serial_busy_i),
      .e1_wr_ok_i     (e1_wr_ok_i),
      .e1_kill_i      (e1_kill_i),
      .rf_we_i        (rf_we_i),
      .rf_waddr_i     (rf_waddr_i),
      .rf_wdata_i     (rf_wdata_i),
      .fl_we_i        (fl_we_i),
      .fl_waddr_i     (fl_waddr_i),
      .fl_wdata_i     (fl_wdata_i),
      .fw_we_i        (fpr_we_i),
      .fw_waddr_i     (fpr_waddr_i),
      .fw_wdata_i     (fpr_wdata_i),
      .dbg_rd_i       (dbg_halted_i),
      .dbg_gpr_idx_i  (dbg_gpr_req_i.idx),
      .dbg_gpr_rdata_o(dbg_gpr_rdata_o),
      .dbg_fpr_idx_i  (dbg_fpr_req_i.idx),
      .dbg_fpr_rdata_o(dbg_fpr_rdata_o),
      .d_valid_o      (d_valid_o),
      .d_swap_o       (d_swap_o),
      .d_pos_o        (d_pos_o),
      .d_fp_o         (d_fp_o),
      .ev_dual_o      (ev_dual_o),
      .ev_stall_o     (ev_stall_o)
  );

endmodule
