// od_core_exec: E1, E2 and W of both slots. od_core_ex runs E1 (ALUs, branch unit, multiplier,
// divider, LSU and MAC requests, CSR read, predicates); od_core_wb completes E2, commits at W and
// forms the retire records; od_lsu (slot 0, with its TCM, BIU and core-local ports), od_mac
// (slot 1), od_core_fp (od_fpu in slot 1) and od_branch_file are the shared units.
// Latency: as its units (doc/core.rst); the LSU's E1 and E2 holds, the unfinished divide and the
// FPU's E1 hold go out to od_core's stage control, whose stage holds come back in.
// Handshakes: TCM, BIU and core-local register ports as in doc/tcm.rst and doc/lsu.rst.
module od_core_exec
  import od_pkg::*;
  import od_core_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type dtcm_req_t = od_tcm_pkg::od_dtcm_req_t,
    parameter type dtcm_core_req_t = od_tcm_pkg::od_dtcm_core_req_t,
    parameter type dtcm_core_rsp_t = od_tcm_pkg::od_dtcm_core_rsp_t,
    parameter type itcm_req_t = od_tcm_pkg::od_itcm_req_t,
    parameter type itcm_rsp_t = od_tcm_pkg::od_itcm_rsp_t,
    parameter type retire_t = od_pkg::od_retire_bundle_t,
    parameter type biu_ld_req_t = od_biu_pkg::od_biu_ld_req_t,
    parameter type biu_ld_rsp_t = od_biu_pkg::od_biu_ld_rsp_t,
    parameter type biu_st_req_t = od_biu_pkg::od_biu_st_req_t,
    parameter type reg_req_t = od_irq_pkg::od_reg_req_t,
    parameter type reg_rsp_t = od_irq_pkg::od_reg_rsp_t,
    localparam int unsigned NumWp = (Cfg.num_watchpoints > 0) ? Cfg.num_watchpoints : 1
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test: clock gates on
    // E1 stage (od_core_ex)
    input logic [NUM_SLOT-1:0] d_valid_i,  // slot issues
    input logic d_swap_i,  // slot 0 takes position 1
    input od_e1_rec_t [NUM_SLOT-1:0] d_pos_i,  // record per bundle position
    input logic stall_e1_i,  // E1 is held
    input logic stall_e2_i,  // E2 is held
    input logic flush_i,  // trap flush from W
    input logic irq_kill_i,  // interrupt take: kill E1
    output od_csr_rd_req_t e1_csr_rd_req_o,  // read request
    output logic e1_csr_rd_we_o,  // it also writes
    input word_t csr_rdata_i,  // merged read data
    input logic csr_illegal_i,  // illegal access
    output logic div_wait_o,  // divide not finished
    output logic [NUM_SLOT-1:0] e1_valid_o,  // E1 slot valid
    output logic e1_serial_o,  // serializing in E1
    output logic [NUM_SLOT-1:0] e1_wr_ok_o,  // E1 slot writes
    output logic [NUM_SLOT-1:0] e1_kill_o,  // E1 slot killed
    output logic mispredict_o,  // kill D and younger
    output logic e1_lp_wr_o,  // setup leaves E1
    output logic e1_lp_lid_o,  // its loop
    output word_t e1_lp_start_o,  // pc + 4
    output word_t e1_lp_last_o,  // pc + offset - 2
    output word_t e1_lp_count_o,  // count
    output logic lp_kill_o,  // its redirect: kill D
    output od_redirect_t redirect_br_o,  // registered redirect
    output od_bp_update_t bp_update_br_o,  // resolution
    output logic [NUM_SLOT-1:0] e2_valid_o,  // E2 slot valid
    output od_e2_rec_t [NUM_SLOT-1:0] e2_rec_o,  // E2 records
    // E2 and W stages (od_core_wb)
    output logic [NUM_SLOT-1:0] w_valid_o,  // W slot valid
    output od_w_rec_t [NUM_SLOT-1:0] w_rec_o,  // W records
    input logic stall_w_i,  // W is held (WFI)
    output logic w_serial_o,  // serializing in W
    output logic [2:0] w_rf_we_o,  // write enable
    output reg_idx_t [2:0] w_rf_waddr_o,  // register
    output word_t [2:0] w_rf_wdata_o,  // value
    output logic [2:0] w_df_we_o,  // GPR flag write
    output reg_idx_t [2:0] w_df_waddr_o,  // its register
    output od_dflags_t [2:0] w_df_flags_o,  // its flags
    output logic w_fl_we_o,  // FLW commits
    output reg_idx_t w_fl_waddr_o,  // its FPR
    output word_t w_fl_wdata_o,  // its data
    output logic fs_dirty_o,  // an FPU instruction or FLW commits
    input logic ctx_lb_lock_i,  // odlbctl[0]
    output od_csr_wr_t w_csr_wr_o,  // committed CSR write
    output od_trap_req_t trap_req_o,  // to od_trap
    output logic refetch_o,  // refetch after commit
    output word_t refetch_pc_o,  // refetch address
    // the trap PC is the mtvec base; the mode bits are read by od_csr
    /* verilator lint_off UNUSEDSIGNAL */
    input word_t mtvec_i,  // exception entry
    /* verilator lint_on UNUSEDSIGNAL */
    output word_t [NUM_SLOT-1:0] hw_e2_end_pc_o,  // E2 pc + length
    output logic hw_w_load_o,  // E2/W register loads
    output logic [NUM_SLOT-1:0] hw_commit_o,  // leaves W committed
    output logic [NUM_SLOT-1:0] hw_taken_o,  // taken transfer or MRET
    output logic [NUM_SLOT-1:0][NUM_HWLOOP-1:0] hw_mark_o,  // loop marks
    output logic hw_lp_valid_o,  // LPSETUP commits
    output logic hw_lp_lid_o,  // its loop
    output word_t hw_lp_end_o,  // its end
    output word_t hw_lp_count_o,  // its count
    output logic hw_lbctl_valid_o,  // LBCTL commits
    output logic [1:0] hw_lbctl_op_o,  // its operation
    input word_t [NUM_SLOT-1:0] hw_next_pc_i,  // next PC unless taken
    input logic hw_kill_young_i,  // the older refetches
    input od_redirect_t hw_redirect_i,  // loop refetch request
    output od_bp_update_t bp_update_w_o,  // kind CF_NONE
    input logic intr_mark_i,  // mark the next record leaving W
    input logic intr_ovf_i,  // ... as an overflow trap
    input od_irq_pkg::irq_id_t intr_id_i,  // entered or chained source
    input od_irq_pkg::irq_prio_t intr_prio_i,  // its priority
    input logic mret_chain_i,  // the MRET in W chains
    input logic mret_ufl_i,  // the MRET in W raises the underflow exception
    input word_t mret_next_pc_i,  // next PC of the MRET in W (od_trap)
    input logic vec_valid_i,  // handler redirect of a vector read (od_fetch)
    input word_t vec_pc_i,  // its PC, the handler address
    output logic w_retire_o,  // an instruction leaves W
    output word_t w_next_pc_o,  // next PC after the youngest leaving W
    output logic [1:0] instret_inc_o,  // registered count
    output retire_t retire_o,  // instructions leaving W, rec[0] older
    output od_dbg_pkg::od_dbg_acc_t e2_acc_o,  // slot-0 access performed in E2
    input logic [NumWp-1:0] dbg_wp_hit_i,  // watchpoints matching it (late)
    output logic [NumWp-1:0] dbg_wp_commit_o,  // the W instruction with these hits commits
    input logic dbg_ebreak_halt_i,  // CTRL.EBREAK_HALT
    output logic dbg_ebreak_o,  // the EBREAK in W halts: no commit, no trap
    // FP side (od_core_fp)
    output logic fpr_we_o,  // FW write
    output word_t fpr_wdata_o,  // its value (late)
    input od_fp_e1_t [NUM_SLOT-1:0] d_fp_i,  // values and selects
    output logic fpu_hold_o,  // FDIV/FSQRT not finished
    output reg_idx_t fpr_waddr_o,  // its FPR (registered)
    output logic [2:0] frm_o,  // committed frm
    output od_csr_rd_rsp_t csr_fpu_rsp_o,  // answer
    // Branch file (od_branch_file)
    input logic [2:0] df_we_i,  // a GPR write commits
    input reg_idx_t [2:0] df_waddr_i,  // its register (x0 ignored)
    input od_dflags_t [2:0] df_flags_i,  // its flags
    input od_csr_rd_req_t csr_rd_req_i,  // E1 read request
    output od_csr_rd_rsp_t csr_bf_rsp_o,  // hit and data for odflags/odgprsat
    input od_csr_wr_t csr_wr_i,  // W write broadcast
    output logic [NUM_SFLAG-1:0] ctx_sflags_o,  // static flags
    output logic [NUM_GPR-1:0] ctx_gpr_z_o,  // z of x[i] (bit 0 is 0)
    output logic [NUM_GPR-1:0] ctx_gpr_s_o,  // s of x[i] (bit 0 is 0)
    output logic [NUM_GPR-1:0] ctx_gpr_v_o,  // v of x[i] (bit 0 is 0)
    input logic ctx_restore_i,  // load the flags below
    // the branch file and the MAC unit restore their fields of the context only
    /* verilator lint_off UNUSEDSIGNAL */
    input od_ss_ctx_t ctx_rst_i,  // static flags
    /* verilator lint_on UNUSEDSIGNAL */
    // Load-store unit (od_lsu)
    output logic lsu_e1_hold_o,  // the LSU cannot take the E1 instruction
    output logic lsu_e2_hold_o,  // the E2 access waits
    output od_csr_rd_rsp_t csr_lsu_rsp_o,  // hit and data
    output dtcm_core_req_t xdtcm_core_req_o,  // E1 load reads, one per bank
    input logic xdtcm_core_gnt_i,  // core grant
    input dtcm_core_rsp_t xdtcm_core_rsp_i,  // read data per bank in E2
    output dtcm_req_t xdtcm_drain_req_o,  // store-buffer head
    input logic xdtcm_drain_gnt_i,  // drain accepted
    output dtcm_core_req_t ydtcm_core_req_o,  // E1 load reads, one per bank
    input logic ydtcm_core_gnt_i,  // core grant
    input dtcm_core_rsp_t ydtcm_core_rsp_i,  // read data per bank in E2
    output dtcm_req_t ydtcm_drain_req_o,  // store-buffer head
    input logic ydtcm_drain_gnt_i,  // drain accepted
    output itcm_req_t itcm_core_req_o,  // data-side load from E2
    input logic itcm_core_gnt_i,  // core grant
    input itcm_rsp_t itcm_core_rsp_i,  // line the cycle after the grant
    output itcm_req_t itcm_drain_req_o,  // store-buffer head
    input logic itcm_drain_gnt_i,  // drain accepted
    output logic sb_full_o,  // store buffer full: drain first
    input logic tcm_force_i,  // forced AXI-slave slot this cycle
    output biu_ld_req_t biu_ld_req_o,  // AXI load from E2
    input logic biu_ld_gnt_i,  // load taken
    input biu_ld_rsp_t biu_ld_rsp_i,  // load beat or bus error
    input logic biu_ld_overlap_i,  // a write in flight overlaps the load
    output biu_st_req_t biu_st_req_o,  // store-buffer head for AXI space
    input logic biu_st_gnt_i,  // store taken (posted)
    input logic biu_wr_idle_i,  // no AXI write in flight
    output reg_req_t periph_req_o,  // registered load or store request
    input reg_rsp_t periph_rsp_i,  // response the cycle after the request
    output od_pmp_pkg::od_pmp_data_req_t pmp_x_req_o,  // X or single access (lower halfword)
    output od_pmp_pkg::od_pmp_data_req_t pmp_y_req_o,  // Y access of the dual load (lower halfword)
    output od_pmp_pkg::od_pmp_data_req_t pmp_xu_req_o,  // upper halfword of a 32-bit DTCM load
    output od_pmp_pkg::od_pmp_data_req_t pmp_yu_req_o,  // upper halfword of the Y half
    input logic pmp_x_allow_i,  // the X or single access may be performed
    input logic pmp_y_allow_i,  // the Y access may be performed
    input logic pmp_xu_allow_i,  // the X upper halfword may be read
    input logic pmp_yu_allow_i,  // the Y upper halfword may be read
    // MAC unit (od_mac)
    output od_csr_rd_rsp_t csr_mac_rsp_o,  // hit and data for acc0l..acc3h
    output acc_t [NUM_ACC-1:0] ctx_acc_o,  // committed accumulators
    // Shadow-stack context (accumulator V flags)
    output logic [NUM_ACC-1:0] ctx_acc_v_o  // shadow-stack context: accumulator V flags
);

  import od_isa_pkg::*;
  import od_mac_pkg::od_mac_req_t;
  import od_dec_pkg::od_agu_d_t;
  import od_dec_pkg::od_agu_fwd_t;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_core_exec: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Signals between the units
  // -----------------------------------------------------------------------------------------------
  logic           [NUM_SFLAG-1:0]      sflags;
  reg_idx_t       [ NUM_SLOT-1:0]      pr_idx;
  od_dflags_t     [ NUM_SLOT-1:0]      pr_dflags;
  logic           [ NUM_SLOT-1:0][4:0] pe_pred;
  logic           [NUM_SFLAG-1:0]      e1_sflags;
  od_dflags_t     [ NUM_SLOT-1:0]      pe_dflags;
  logic           [ NUM_SLOT-1:0]      pe_true;
  od_flog_op_e    [ NUM_SLOT-1:0]      fl_op;
  sflag_idx_t     [ NUM_SLOT-1:0]      fl_fs1;
  sflag_idx_t     [ NUM_SLOT-1:0]      fl_fs2;
  logic           [ NUM_SLOT-1:0]      fl_result;
  od_csr_rd_req_t                      csr_rb;
  od_lsu_req_t                         lsu_req;
  logic                                lsu_pred_off;
  word_t                               fp_st_data;
  logic                                fpu_valid;
  logic           [         31:0]      fpu_instr;
  word_t                               fpu_gpr_a;
  word_t                               fpu_gpr_b;
  logic                                mul_valid;
  word_t                               mul_result;
  od_mac_req_t                         mac_req;
  logic                                mac_pred_off;
  od_dflags_t                          mac_pr_dflags;
  od_lsu_rsp_t                         lsu_rsp;
  logic                                mac_e2_valid;
  word_t                               mac_result;
  // z and s of the MAC GPR result are derived from the W value like every GPR
  // result's flags; only v comes from the unit
  /* verilator lint_off UNUSEDSIGNAL */
  od_dflags_t                          mac_dflags;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                fpu_e2_gpr;
  word_t                               fpu_e2_result;
  word_t          [ NUM_SLOT-1:0]      e2_result;
  logic           [ NUM_SLOT-1:0]      e2_res_v;
  word_t                               e2_rd2_data;
  word_t          [ NUM_SLOT-1:0]      e1_result;
  od_agu_d_t                           agu_d;
  od_agu_fwd_t                         agu_fwd;
  logic           [  NUM_ACC-1:0]      mac_acc_we;
  acc_t           [          1:0]      mac_acc_wdata;
  logic           [ NUM_SLOT-1:0]      sf_we;
  sflag_idx_t     [ NUM_SLOT-1:0]      sf_idx;
  logic           [ NUM_SLOT-1:0]      sf_val;
  logic           [          4:0]      fpr_fflags;
  logic           [          4:0]      fflags;
  logic                                lsu_commit;
  logic                                mac_commit;
  logic           [  NUM_ACC-1:0]      acc_v;

  // -----------------------------------------------------------------------------------------------
  // E1 stage
  // -----------------------------------------------------------------------------------------------
  od_core_ex #(
      .Cfg(Cfg)
  ) u_ex (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .d_valid_i      (d_valid_i),
      .d_swap_i       (d_swap_i),
      .d_pos_i        (d_pos_i),
      .stall_e1_i     (stall_e1_i),
      .stall_e2_i     (stall_e2_i),
      .stall_w_i      (stall_w_i),
      .flush_i        (flush_i),
      .irq_kill_i     (irq_kill_i),
      .e2_result_i    (e2_result),
      .e2_res_v_i     (e2_res_v),
      .e2_rd2_data_i  (e2_rd2_data),
      .sflags_i       (sflags),
      .pr_idx_o       (pr_idx),
      .pr_dflags_i    (pr_dflags),
      .pe_pred_o      (pe_pred),
      .e1_sflags_o    (e1_sflags),
      .pe_dflags_o    (pe_dflags),
      .pe_true_i      (pe_true),
      .fl_op_o        (fl_op),
      .fl_fs1_o       (fl_fs1),
      .fl_fs2_o       (fl_fs2),
      .fl_result_i    (fl_result),
      .csr_rb_i       (csr_rb),
      .csr_rd_req_o   (e1_csr_rd_req_o),
      .csr_rd_we_o    (e1_csr_rd_we_o),
      .csr_rdata_i    (csr_rdata_i),
      .csr_illegal_i  (csr_illegal_i),
      .lsu_req_o      (lsu_req),
      .lsu_pred_off_o (lsu_pred_off),
      .fp_st_data_i   (fp_st_data),
      .fpu_valid_o    (fpu_valid),
      .fpu_instr_o    (fpu_instr),
      .fpu_gpr_a_o    (fpu_gpr_a),
      .fpu_gpr_b_o    (fpu_gpr_b),
      .mul_valid_o    (mul_valid),
      .mul_result_o   (mul_result),
      .mac_req_o      (mac_req),
      .mac_pred_off_o (mac_pred_off),
      .mac_pr_dflags_i(mac_pr_dflags),
      .div_wait_o     (div_wait_o),
      .e1_valid_o     (e1_valid_o),
      .e1_serial_o    (e1_serial_o),
      .e1_wr_ok_o     (e1_wr_ok_o),
      .e1_kill_o      (e1_kill_o),
      .mispredict_o   (mispredict_o),
      .lp_wr_o        (e1_lp_wr_o),
      .lp_lid_o       (e1_lp_lid_o),
      .lp_start_o     (e1_lp_start_o),
      .lp_last_o      (e1_lp_last_o),
      .lp_count_o     (e1_lp_count_o),
      .lp_kill_o      (lp_kill_o),
      .redirect_br_o  (redirect_br_o),
      .bp_update_o    (bp_update_br_o),
      .e1_result_o    (e1_result),
      .e2_valid_o     (e2_valid_o),
      .e2_rec_o       (e2_rec_o)
  );

  // -----------------------------------------------------------------------------------------------
  // E2 and W stages
  // -----------------------------------------------------------------------------------------------
  od_core_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .e2_valid_i       (e2_valid_o),
      .e2_rec_i         (e2_rec_o),
      .lsu_rsp_i        (lsu_rsp),
      .mul_valid_i      (mul_valid),
      .mul_result_i     (mul_result),
      .mac_valid_i      (mac_e2_valid),
      .mac_result_i     (mac_result),
      .mac_v_i          (mac_dflags.v),
      .fpu_gpr_i        (fpu_e2_gpr),
      .fpu_result_i     (fpu_e2_result),
      .e2_result_o      (e2_result),
      .e2_res_v_o       (e2_res_v),
      .e2_rd2_data_o    (e2_rd2_data),
      .mac_acc_we_i     (mac_acc_we),
      .mac_acc_wdata_i  (mac_acc_wdata),
      .stall_e2_i       (stall_e2_i),
      .stall_w_i        (stall_w_i),
      .flush_i          (flush_i),
      .w_valid_o        (w_valid_o),
      .w_rec_o          (w_rec_o),
      .w_serial_o       (w_serial_o),
      .rf_we_o          (w_rf_we_o),
      .rf_waddr_o       (w_rf_waddr_o),
      .rf_wdata_o       (w_rf_wdata_o),
      .sf_we_o          (sf_we),
      .sf_idx_o         (sf_idx),
      .sf_val_o         (sf_val),
      .df_we_o          (w_df_we_o),
      .df_waddr_o       (w_df_waddr_o),
      .df_flags_o       (w_df_flags_o),
      .sflags_i         (sflags),
      .fl_we_o          (w_fl_we_o),
      .fl_waddr_o       (w_fl_waddr_o),
      .fl_wdata_o       (w_fl_wdata_o),
      .fs_dirty_o       (fs_dirty_o),
      .fpr_we_i         (fpr_we_o),
      .fpr_wdata_i      (fpr_wdata_o),
      .fpr_fflags_i     (fpr_fflags),
      .fflags_i         (fflags),
      .lb_lock_i        (ctx_lb_lock_i),
      .csr_wr_o         (w_csr_wr_o),
      .trap_req_o       (trap_req_o),
      .refetch_o        (refetch_o),
      .refetch_pc_o     (refetch_pc_o),
      .trap_pc_i        ({mtvec_i[31:2], 2'b00}),
      .hw_e2_end_pc_o   (hw_e2_end_pc_o),
      .hw_w_load_o      (hw_w_load_o),
      .hw_commit_o      (hw_commit_o),
      .hw_taken_o       (hw_taken_o),
      .hw_mark_o        (hw_mark_o),
      .hw_lp_valid_o    (hw_lp_valid_o),
      .hw_lp_lid_o      (hw_lp_lid_o),
      .hw_lp_end_o      (hw_lp_end_o),
      .hw_lp_count_o    (hw_lp_count_o),
      .hw_lbctl_valid_o (hw_lbctl_valid_o),
      .hw_lbctl_op_o    (hw_lbctl_op_o),
      .hw_next_pc_i     (hw_next_pc_i),
      .hw_kill_young_i  (hw_kill_young_i),
      .hw_redirect_i    (hw_redirect_i),
      .lsu_commit_o     (lsu_commit),
      .mac_commit_o     (mac_commit),
      .bp_update_o      (bp_update_w_o),
      .csr_rb_o         (csr_rb),
      .csr_rdata_i      (csr_rdata_i),
      .intr_mark_i      (intr_mark_i),
      .intr_ovf_i       (intr_ovf_i),
      .intr_id_i        (intr_id_i),
      .intr_prio_i      (intr_prio_i),
      .mret_chain_i     (mret_chain_i),
      .mret_ufl_i       (mret_ufl_i),
      .mret_next_pc_i   (mret_next_pc_i),
      .vec_valid_i      (vec_valid_i),
      .vec_pc_i         (vec_pc_i),
      .w_retire_o       (w_retire_o),
      .w_next_pc_o      (w_next_pc_o),
      .instret_inc_o    (instret_inc_o),
      .retire_o         (retire_o),
      .dbg_e2_acc_o     (e2_acc_o),
      .dbg_wp_hit_i     (dbg_wp_hit_i),
      .dbg_wp_commit_o  (dbg_wp_commit_o),
      .dbg_ebreak_halt_i(dbg_ebreak_halt_i),
      .dbg_ebreak_o     (dbg_ebreak_o)
  );
  // -----------------------------------------------------------------------------------------------
  // Branch file
  // -----------------------------------------------------------------------------------------------
  od_branch_file #(
      .Cfg(Cfg)
  ) u_branch_file (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sf_we_i     (sf_we),
      .sf_idx_i    (sf_idx),
      .sf_val_i    (sf_val),
      .gpr_we_i    (df_we_i),
      .gpr_waddr_i (df_waddr_i),
      .gpr_dflags_i(df_flags_i),
      .csr_rd_req_i(csr_rd_req_i),
      .csr_rd_rsp_o(csr_bf_rsp_o),
      .csr_wr_i    (csr_wr_i),
      .acc_v_i     (acc_v),
      .sflags_o    (sflags),
      .pr_idx_i    (pr_idx),
      .pr_dflags_o (pr_dflags),
      .pe_pred_i   (pe_pred),
      .e1_sflags_i (e1_sflags),
      .pe_dflags_i (pe_dflags),
      .pe_true_o   (pe_true),
      .fl_op_i     (fl_op),
      .fl_fs1_i    (fl_fs1),
      .fl_fs2_i    (fl_fs2),
      .fl_result_o (fl_result),
      .ss_sflags_o (ctx_sflags_o),
      .ss_gpr_z_o  (ctx_gpr_z_o),
      .ss_gpr_s_o  (ctx_gpr_s_o),
      .ss_gpr_v_o  (ctx_gpr_v_o),
      .ss_restore_i(ctx_restore_i),
      .ss_sflags_i (ctx_rst_i.sflags),
      .ss_gpr_z_i  (ctx_rst_i.gpr_z),
      .ss_gpr_s_i  (ctx_rst_i.gpr_s),
      .ss_gpr_v_i  (ctx_rst_i.gpr_v)
  );

  // -----------------------------------------------------------------------------------------------
  // Load-store unit. od_agu registers the slot-0 D record's addressing fields and operand A itself
  // (its own D/E1 register), so its E1 logic starts at its own flops.
  // -----------------------------------------------------------------------------------------------
  // The slot-0 record is position d_swap_i; an excepting instruction never reaches the AGU (its
  // E1 request is not valid), so its fields need no override here.
  always_comb begin : p_agu_d
    agu_d.op      = d_pos_i[d_swap_i].dec.lsu_op;
    agu_d.ar_form = d_pos_i[d_swap_i].dec.lsu_ar_form;
    agu_d.amode   = d_pos_i[d_swap_i].dec.lsu_amode;
    agu_d.ar      = d_pos_i[d_swap_i].dec.lsu_ar;
    agu_d.ar_y    = d_pos_i[d_swap_i].dec.lsu_ar_y;
    agu_d.ar_sel  = d_pos_i[d_swap_i].dec.lsu_ar_sel;
    agu_d.offset  = d_pos_i[d_swap_i].dec.imm;
    agu_d.opa     = d_pos_i[d_swap_i].opa;
    agu_d.sel_a   = d_pos_i[d_swap_i].sel_a;
  end

  assign agu_fwd = '{e1_result: e1_result, e2_result: e2_result, e2_rd2: e2_rd2_data};

  od_lsu #(
      .Cfg            (Cfg),
      .dtcm_req_t     (dtcm_req_t),
      .dtcm_core_req_t(dtcm_core_req_t),
      .dtcm_core_rsp_t(dtcm_core_rsp_t),
      .itcm_req_t     (itcm_req_t),
      .itcm_rsp_t     (itcm_rsp_t),
      .biu_ld_req_t   (biu_ld_req_t),
      .biu_ld_rsp_t   (biu_ld_rsp_t),
      .biu_st_req_t   (biu_st_req_t)
  ) u_lsu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .e1_adv_i         (!stall_e1_i),
      .e2_adv_i         (!stall_e2_i),
      .w_adv_i          (!stall_w_i),
      .kill_e1_i        (flush_i || irq_kill_i),
      .kill_e2_i        (flush_i),
      .commit_i         (lsu_commit),
      .agu_d_i          (agu_d),
      .agu_fwd_i        (agu_fwd),
      .e1_pred_off_i    (lsu_pred_off),
      .e1_hold_o        (lsu_e1_hold_o),
      .e2_hold_o        (lsu_e2_hold_o),
      .req_i            (lsu_req),
      .rsp_o            (lsu_rsp),
      .csr_rd_req_i     (csr_rd_req_i),
      .csr_rd_rsp_o     (csr_lsu_rsp_o),
      .csr_wr_i         (csr_wr_i),
      .xdtcm_core_req_o (xdtcm_core_req_o),
      .xdtcm_core_gnt_i (xdtcm_core_gnt_i),
      .xdtcm_core_rsp_i (xdtcm_core_rsp_i),
      .xdtcm_drain_req_o(xdtcm_drain_req_o),
      .xdtcm_drain_gnt_i(xdtcm_drain_gnt_i),
      .ydtcm_core_req_o (ydtcm_core_req_o),
      .ydtcm_core_gnt_i (ydtcm_core_gnt_i),
      .ydtcm_core_rsp_i (ydtcm_core_rsp_i),
      .ydtcm_drain_req_o(ydtcm_drain_req_o),
      .ydtcm_drain_gnt_i(ydtcm_drain_gnt_i),
      .itcm_core_req_o  (itcm_core_req_o),
      .itcm_core_gnt_i  (itcm_core_gnt_i),
      .itcm_core_rsp_i  (itcm_core_rsp_i),
      .itcm_drain_req_o (itcm_drain_req_o),
      .itcm_drain_gnt_i (itcm_drain_gnt_i),
      .sb_full_o        (sb_full_o),
      .tcm_force_i      (tcm_force_i),
      .biu_ld_req_o     (biu_ld_req_o),
      .biu_ld_gnt_i     (biu_ld_gnt_i),
      .biu_ld_rsp_i     (biu_ld_rsp_i),
      .biu_ld_overlap_i (biu_ld_overlap_i),
      .biu_st_req_o     (biu_st_req_o),
      .biu_st_gnt_i     (biu_st_gnt_i),
      .biu_wr_idle_i    (biu_wr_idle_i),
      .periph_req_o     (periph_req_o),
      .periph_rsp_i     (periph_rsp_i),
      .pmp_x_req_o      (pmp_x_req_o),
      .pmp_y_req_o      (pmp_y_req_o),
      .pmp_xu_req_o     (pmp_xu_req_o),
      .pmp_yu_req_o     (pmp_yu_req_o),
      .pmp_x_allow_i    (pmp_x_allow_i),
      .pmp_y_allow_i    (pmp_y_allow_i),
      .pmp_xu_allow_i   (pmp_xu_allow_i),
      .pmp_yu_allow_i   (pmp_yu_allow_i)
  );
  // -----------------------------------------------------------------------------------------------
  // MAC unit (slot 1): accumulators, their CSRs and V flags, the accumulator predicate port
  // -----------------------------------------------------------------------------------------------
  // The in-flight write masks serve nothing here: the predicate interlock uses the decoded
  // accumulator writes of the E1 record (registered in the scoreboard), and no accumulator data
  // hazard stalls. busy_o is not needed: the interrupt entry drains E2 and W by the stage state.
  od_mac #(
      .Cfg(Cfg)
  ) u_mac (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_mode_i),
      .e1_adv_i     (!stall_e1_i),
      .e2_adv_i     (!stall_e2_i),
      .w_adv_i      (!stall_w_i),
      .kill_e1_i    (e1_kill_o[1]),
      .kill_e2_i    (flush_i),
      .commit_i     (mac_commit),
      .e1_pred_off_i(mac_pred_off),
      .req_i        (mac_req),
      /* verilator lint_off PINCONNECTEMPTY */
      .acc_wr_e1_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .e2_valid_o   (mac_e2_valid),
      .e2_result_o  (mac_result),
      .e2_dflags_o  (mac_dflags),
      /* verilator lint_off PINCONNECTEMPTY */
      .acc_wr_e2_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .w_acc_we_o   (mac_acc_we),
      .w_acc_wdata_o(mac_acc_wdata),
      /* verilator lint_off PINCONNECTEMPTY */
      .busy_o       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pr_idx_i     (pr_idx[1][1:0]),
      .pr_dflags_o  (mac_pr_dflags),
      .csr_rd_req_i (csr_rd_req_i),
      .csr_rd_rsp_o (csr_mac_rsp_o),
      .csr_wr_i     (csr_wr_i),
      .acc_v_o      (acc_v),
      .ss_acc_o     (ctx_acc_o),
      .ss_restore_i (ctx_restore_i),
      .ss_acc_i     (ctx_rst_i.acc),
      .ss_v_i       (ctx_rst_i.acc_v)
  );

  // -----------------------------------------------------------------------------------------------
  // FP side (slot 1 FPU, slot 0 FSW data): its E1 kill is the slot-1 kill that also cancels the
  // divider (flush, interrupt take, mispredict of an older branch), so every cause that cancels a
  // DIV cancels an FDIV/FSQRT
  // -----------------------------------------------------------------------------------------------
  od_core_fp #(
      .Cfg(Cfg)
  ) u_fp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_mode_i),
      .d_fp_i       (d_fp_i),
      .d_fpu_op_i   (d_pos_i[!d_swap_i].dec.fpu_op),
      .stall_e1_i   (stall_e1_i),
      .stall_e2_i   (stall_e2_i),
      .stall_w_i    (stall_w_i),
      .flush_i      (flush_i),
      .kill_e1_i    (e1_kill_o[1]),
      .commit_i     (mac_commit),
      .e1_fpu_i     (fpu_valid),
      .e1_instr_i   (fpu_instr),
      .e1_gpr_a_i   (fpu_gpr_a),
      .e1_gpr_b_i   (fpu_gpr_b),
      .e1_pred_off_i(mac_pred_off),
      .w_ld_data_i  (w_rec_o[0].ins.result),
      .st_data_o    (fp_st_data),
      .e1_hold_o    (fpu_hold_o),
      .e2_gpr_o     (fpu_e2_gpr),
      .e2_result_o  (fpu_e2_result),
      .fpr_we_o     (fpr_we_o),
      .fpr_waddr_o  (fpr_waddr_o),
      .fpr_wdata_o  (fpr_wdata_o),
      .fpr_fflags_o (fpr_fflags),
      .frm_o        (frm_o),
      .fflags_o     (fflags),
      .csr_rd_req_i (csr_rd_req_i),
      .csr_rd_rsp_o (csr_fpu_rsp_o),
      .csr_wr_i     (csr_wr_i)
  );
  // The accumulator V flags of the saved context (od_mac's status, also read by the branch file)
  assign ctx_acc_v_o = acc_v;

  // -----------------------------------------------------------------------------------------------
  // Assertions: handshakes between od_core_ex, od_core_wb and the shared units (doc/core.rst):
  // the LSU request comes from slot 0 of E1, the MAC and FPU requests from slot 1 of E1 and never
  // together, the MAC's E2 result from slot 1 of E2
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_exec_lsu_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_req.valid |-> e1_valid_o[0])
  else $error("od_core_exec: LSU request without a slot-0 E1 instruction");

  a_exec_mac_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mac_req.valid |-> e1_valid_o[1])
  else $error("od_core_exec: MAC request without a slot-1 E1 instruction");

  a_exec_fpu_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fpu_valid |-> e1_valid_o[1])
  else $error("od_core_exec: FPU request without a slot-1 E1 instruction");

  a_exec_slot1_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mac_req.valid && fpu_valid))
  else $error("od_core_exec: MAC and FPU requests from one slot-1 instruction");

  a_exec_mac_e2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mac_e2_valid |-> e2_valid_o[1])
  else $error("od_core_exec: MAC E2 result without a slot-1 E2 instruction");

  // od_core_ex's W forwarding registers are a copy of the W record's fields that E1 reads
  a_exec_wf_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_ex.wf_valid_q == w_valid_o)
  else $error("od_core_exec: W forwarding valid bits differ from W");

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_assert_wf
    a_exec_wf_rec :
    assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o[s] |->
      ((u_ex.wf_q[s].result == w_rec_o[s].ins.result) &&
       (u_ex.wf_q[s].res_v == w_rec_o[s].ins.res_v) &&
       (u_ex.wf_q[s].rd_we == w_rec_o[s].ins.rd_we) && (u_ex.wf_q[s].rd == w_rec_o[s].ins.rd) &&
       (u_ex.wf_q[s].sf_we == w_rec_o[s].ins.sf_we) &&
       (u_ex.wf_q[s].sf_idx == w_rec_o[s].ins.sf_idx) &&
       (u_ex.wf_q[s].sf_val == w_rec_o[s].ins.sf_val)))
    else $error("od_core_exec: W forwarding record differs from W");
  end

  a_exec_wf_rd2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o[0] |->
    ((u_ex.wfy_q.we == w_rec_o[0].ins.rd2_we) && (u_ex.wfy_q.rd == w_rec_o[0].ins.rd2) &&
     (u_ex.wfy_q.data == w_rec_o[0].rd2_data)))
  else $error("od_core_exec: W forwarding rd_y differs from W");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
