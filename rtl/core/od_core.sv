// od_core: the Omaha-DSP pipeline F1, F2, D, E1, E2, W with two lockstep slots, without memories.
// Function: od_fetch (F1/F2) and od_align feed bundles of two instructions to the D stage
// (od_core_id: decode, issue, scoreboard, register file); od_core_ex runs E1 (ALUs, branch unit,
// multiplier, divider, LSU and MAC requests, CSR read, predicates); od_core_wb completes E2 and
// commits at W; od_lsu (slot 0), od_mac (slot 1, accumulators), od_csr, od_trap and
// od_branch_file are the shared units; od_hwloop (zero-overhead loops, back edges taken by fetch,
// counts decremented at W) and od_loop_buffer (fetch lines of loop bodies, ITCM reads suppressed)
// serve the front end; od_pmp checks the F1 fetch line and the LSU's E2 accesses. The TCM ports
// of the fetch unit and of the LSU are ports of od_core; the TCM banks and arbiters sit in
// od_dsp_top.
// Stage control (one set for both slots): W is held by a waiting WFI; E2 by the LSU's E2 hold
// (data-side ITCM load) or a held W; E1 by the LSU's E1 hold, an unfinished divide or a held E2;
// D issues only into an E1 that advances. Every hold is registered-state based. A trap,
// MRET or refetch at W (including od_hwloop's loop refetch) flushes everything younger
// (od_trap); a mispredict in E1 flushes the younger slot and D; the registered redirects empty
// the align unit in the next cycle and rebuild od_hwloop's fetch-side state.
// Latency: a mispredict costs three cycles, a load, multiply or extract consumer one interlock
// cycle; MACs into one accumulator issue back to back.
// Handshakes: TCM and line-request ports as documented in doc/tcm.rst and doc/fetch.rst.
module od_core #(
    parameter od_pkg::od_cfg_t Cfg              = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             itcm_fetch_req_t = od_pkg::od_itcm_fetch_req_t,
    parameter type             itcm_fetch_rsp_t = od_pkg::od_itcm_fetch_rsp_t,
    parameter type             line_req_t       = od_pkg::od_line_req_t,
    parameter type             line_rsp_t       = od_pkg::od_line_rsp_t,
    parameter type             dtcm_req_t       = od_tcm_pkg::od_dtcm_req_t,
    parameter type             dtcm_rsp_t       = od_tcm_pkg::od_dtcm_rsp_t,
    parameter type             itcm_req_t       = od_tcm_pkg::od_itcm_req_t,
    parameter type             itcm_rsp_t       = od_tcm_pkg::od_itcm_rsp_t,
    parameter type             retire_t         = od_pkg::od_retire_bundle_t,
    parameter type             biu_ld_req_t     = od_biu_pkg::od_biu_ld_req_t,
    parameter type             biu_ld_rsp_t     = od_biu_pkg::od_biu_ld_rsp_t,
    parameter type             biu_st_req_t     = od_biu_pkg::od_biu_st_req_t
) (
    // Clock and reset
    input  logic                   clk_i,                // core clock
    input  logic                   rst_ni,               // asynchronous reset, active low
    input  logic                   test_mode_i,          // scan test: clock gates on
    // Static configuration, sampled at reset
    input  logic            [31:0] boot_addr_i,          // first fetch address
    input  logic            [31:0] hart_id_i,            // mhartid
    // ITCM fetch port (to the ITCM arbiter)
    output itcm_fetch_req_t        itcm_fetch_req_o,     // F1 line request
    input  itcm_fetch_rsp_t        itcm_fetch_rsp_i,     // grant and line data
    // Fetch line-request interface (to the BIU)
    output line_req_t              line_req_o,           // F1 line request
    input  logic                   line_req_ready_i,     // request taken
    input  line_rsp_t              line_rsp_i,           // in-order response
    // X DTCM (load-store unit)
    output dtcm_req_t              xdtcm_core_req_o,     // E1 load read
    input  logic                   xdtcm_core_gnt_i,     // core grant
    input  dtcm_rsp_t              xdtcm_core_rsp_i,     // read data in E2
    output dtcm_req_t              xdtcm_drain_req_o,    // store-buffer head
    input  logic                   xdtcm_drain_gnt_i,    // drain accepted
    // Y DTCM (load-store unit)
    output dtcm_req_t              ydtcm_core_req_o,     // E1 load read
    input  logic                   ydtcm_core_gnt_i,     // core grant
    input  dtcm_rsp_t              ydtcm_core_rsp_i,     // read data in E2
    output dtcm_req_t              ydtcm_drain_req_o,    // store-buffer head
    input  logic                   ydtcm_drain_gnt_i,    // drain accepted
    // ITCM data side (load-store unit)
    output itcm_req_t              itcm_core_req_o,      // data-side load from E2
    input  logic                   itcm_core_gnt_i,      // core grant
    input  itcm_rsp_t              itcm_core_rsp_i,      // line the cycle after the grant
    output itcm_req_t              itcm_drain_req_o,     // store-buffer head
    input  logic                   itcm_drain_gnt_i,     // drain accepted
    // TCM arbitration state and events
    output logic                   sb_full_o,            // store buffer full: drain first
    input  logic                   tcm_force_i,          // forced AXI-slave slot this cycle
    input  logic                   evt_bank_conflict_i,  // a TCM request lost its bank this cycle
    input  logic                   evt_stolen_slot_i,    // a forced slave slot this cycle
    // BIU data side (load-store unit, AXI space)
    output biu_ld_req_t            biu_ld_req_o,         // AXI load from E2
    input  logic                   biu_ld_gnt_i,         // load taken
    input  biu_ld_rsp_t            biu_ld_rsp_i,         // load beat or bus error
    input  logic                   biu_ld_overlap_i,     // a write in flight overlaps the load
    output biu_st_req_t            biu_st_req_o,         // store-buffer head for AXI space
    input  logic                   biu_st_gnt_i,         // store taken (posted)
    input  logic                   biu_wr_idle_i,        // no AXI write in flight
    // Status
    output logic                   sleep_o,              // waiting in WFI (registered)
    // Retire interface
    output retire_t                retire_o              // instructions leaving W, rec[0] older
);

  import od_pkg::*;
  import od_isa_pkg::*;
  import od_core_pkg::*;
  import od_mac_pkg::od_mac_req_t;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_core: illegal configuration");
  end
  if ($bits(retire_t) != $bits(od_retire_bundle_t)) begin : g_check_retire
    $error("od_core: retire_t must be od_pkg::od_retire_bundle_t");
  end

  // -----------------------------------------------------------------------------------------------
  // Signals between the stages
  // -----------------------------------------------------------------------------------------------
  // stage control
  logic stall_w;
  logic stall_e2;
  logic stall_e1;
  logic flush;
  logic mispredict;
  logic pipe_empty;
  logic serial_busy;
  // front end
  od_redirect_t redirect_trap;
  od_redirect_t redirect_br;
  od_bp_update_t bp_update_br;
  od_bp_update_t bp_update_w;
  od_bundle_t bundle;
  logic [1:0] consume;
  logic itcm_read;
  // D/E1
  logic [NUM_SLOT-1:0] d_valid;
  od_e1_rec_t [NUM_SLOT-1:0] d_rec;
  logic ev_dual;
  logic ev_stall;
  // E1
  logic [NUM_SLOT-1:0] e1_valid;
  logic e1_serial;
  logic [NUM_SLOT-1:0] e1_wr_ok;
  logic [NUM_SLOT-1:0] e1_kill;
  logic div_wait;
  logic mul_valid;
  word_t mul_result;
  // E2 and W
  logic [NUM_SLOT-1:0] e2_valid;
  od_e2_rec_t [NUM_SLOT-1:0] e2_rec;
  logic [NUM_SLOT-1:0] w_valid;
  od_w_rec_t [NUM_SLOT-1:0] w_rec;
  logic w_serial;
  logic [2:0] rf_we;
  reg_idx_t [2:0] rf_waddr;
  word_t [2:0] rf_wdata;
  // branch file
  logic [NUM_SLOT-1:0] sf_we;
  sflag_idx_t [NUM_SLOT-1:0] sf_idx;
  logic [NUM_SLOT-1:0] sf_val;
  logic [2:0] df_we;
  reg_idx_t [2:0] df_waddr;
  od_dflags_t [2:0] df_flags;
  logic [NUM_SFLAG-1:0] sflags;
  reg_idx_t [NUM_SLOT-1:0] pr_idx;
  od_dflags_t [NUM_SLOT-1:0] pr_dflags;
  logic [NUM_SLOT-1:0][4:0] pe_pred;
  logic [NUM_SFLAG-1:0] e1_sflags;
  od_dflags_t [NUM_SLOT-1:0] pe_dflags;
  logic [NUM_SLOT-1:0] pe_true;
  od_flog_op_e [NUM_SLOT-1:0] fl_op;
  sflag_idx_t [NUM_SLOT-1:0] fl_fs1;
  sflag_idx_t [NUM_SLOT-1:0] fl_fs2;
  logic [NUM_SLOT-1:0] fl_result;
  // CSR bus
  od_csr_rd_req_t csr_rd_req;
  logic csr_rd_we;
  word_t csr_rdata;
  logic csr_illegal;
  od_csr_rd_rsp_t [4:0] csr_unit_rsp;  // [0] branch file, [1] LSU, [2] MAC, [3] loops, [4] PMP
  od_csr_wr_t csr_wr;
  od_csr_rd_req_t csr_rb;
  logic [1:0] priv;
  word_t mtvec;
  word_t mepc;
  logic irq_wake;
  logic static_pred;
  logic [1:0] instret_inc;
  // trap unit
  od_trap_req_t trap_req;
  logic refetch;
  word_t refetch_pc;
  logic trap_enter;
  word_t trap_mcause;
  word_t trap_mepc;
  word_t trap_mtval;
  logic trap_mret;
  logic wfi_stall;
  // load-store unit
  od_lsu_req_t lsu_req;
  od_lsu_rsp_t lsu_rsp;
  logic lsu_pred_off;
  logic lsu_e1_hold;
  logic lsu_e2_hold;
  logic lsu_commit;
  // PMP checks (od_pmp)
  line_addr_t pmp_fetch_line;
  logic [1:0] pmp_fetch_allow;
  od_pmp_pkg::od_pmp_data_req_t pmp_x_req;
  od_pmp_pkg::od_pmp_data_req_t pmp_y_req;
  logic pmp_x_allow;
  logic pmp_y_allow;
  // MAC unit
  od_mac_req_t mac_req;
  logic mac_pred_off;
  od_dflags_t mac_pr_dflags;
  logic mac_e2_valid;
  word_t mac_result;
  // z and s of the MAC GPR result are derived from the W value like every GPR result's flags;
  // only v comes from the unit
  /* verilator lint_off UNUSEDSIGNAL */
  od_dflags_t mac_dflags;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_ACC-1:0] mac_acc_we;
  acc_t [1:0] mac_acc_wdata;
  logic mac_commit;
  logic [NUM_ACC-1:0] acc_v;

  // -----------------------------------------------------------------------------------------------
  // Stage control
  // -----------------------------------------------------------------------------------------------
  assign stall_w = wfi_stall;
  assign stall_e2 = stall_w || lsu_e2_hold;
  assign stall_e1 = stall_e2 || lsu_e1_hold || div_wait;
  assign pipe_empty = (e1_valid == '0) && (e2_valid == '0) && (w_valid == '0);
  assign serial_busy = e1_serial || w_serial ||
                       (e2_valid[0] && e2_rec[0].serial) || (e2_valid[1] && e2_rec[1].serial);

  // -----------------------------------------------------------------------------------------------
  // Front end: F1, F2 and the align unit
  // -----------------------------------------------------------------------------------------------
  logic                                          fl_valid;
  line_addr_t                                    fl_addr;
  logic         [           1:0]                 fl_start;
  logic         [           1:0]                 fl_end;
  logic         [   FETCH_W-1:0]                 fl_data;
  logic         [           1:0]                 fl_fault;
  logic                                          fl_taken;
  logic         [          31:0]                 fl_target;
  logic         [           1:0]                 fl_loop_end;
  logic         [           2:0]                 fq_count;
  // hardware loops
  logic         [NUM_HWLOOP-1:0]                 hwl_arm;
  logic         [NUM_HWLOOP-1:0][          31:1] hwl_start;
  logic         [NUM_HWLOOP-1:0][          31:1] hwl_last;
  logic         [NUM_HWLOOP-1:0]                 hwl_edge;
  logic         [NUM_HWLOOP-1:0]                 hwl_undo;
  logic                                          rb_valid;
  logic         [           3:0][NUM_HWLOOP-1:0] rb_marks;
  word_t        [  NUM_SLOT-1:0]                 hw_e2_end_pc;
  logic                                          hw_w_load;
  // The younger's commit depends on od_hwloop's kill, which depends on the older's commit only:
  // no loop bit by bit (the Yosys elaboration checks it); Verilator sees the vector whole.
  /* verilator lint_off UNOPTFLAT */
  logic         [  NUM_SLOT-1:0]                 hw_commit;
  /* verilator lint_on UNOPTFLAT */
  logic         [  NUM_SLOT-1:0]                 hw_taken;
  logic         [  NUM_SLOT-1:0][NUM_HWLOOP-1:0] hw_mark;
  logic                                          hw_lp_valid;
  logic                                          hw_lp_lid;
  word_t                                         hw_lp_end;
  word_t                                         hw_lp_count;
  logic                                          hw_lbctl_valid;
  logic         [           1:0]                 hw_lbctl_op;
  word_t        [  NUM_SLOT-1:0]                 hw_next_pc;
  logic                                          hw_kill_young;
  od_redirect_t                                  hw_redirect;
  logic                                          lb_lock_mode;
  logic                                          lb_unlock_all;
  logic                                          lb_inval_all;
  logic                                          lb_inval;
  // loop buffer
  line_addr_t   [           5:0]                 lk_cand;
  logic         [           5:0]                 lk_sel;
  line_addr_t                                    lk_line;
  logic                                          lk_fire;
  logic                                          lk_hit;
  logic                                          lb_f2_kill;
  logic         [   FETCH_W-1:0]                 lb_f2_wdata;
  logic                                          lb_f2_hit;
  logic         [   FETCH_W-1:0]                 lb_f2_rdata;
  logic                                          lb_hit_evt;

  od_fetch #(
      .Cfg       (Cfg),
      .itcm_req_t(itcm_fetch_req_t),
      .itcm_rsp_t(itcm_fetch_rsp_t),
      .line_req_t(line_req_t),
      .line_rsp_t(line_rsp_t)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .boot_addr_i     (boot_addr_i),
      .redirect_trap_i (redirect_trap),
      .redirect_br_i   (redirect_br),
      .bp_update_i     (bp_update_w.valid ? bp_update_w : bp_update_br),
      .static_pred_i   (static_pred),
      .itcm_req_o      (itcm_fetch_req_o),
      .itcm_rsp_i      (itcm_fetch_rsp_i),
      .line_req_o      (line_req_o),
      .line_req_ready_i(line_req_ready_i),
      .line_rsp_i      (line_rsp_i),
      .fl_valid_o      (fl_valid),
      .fl_addr_o       (fl_addr),
      .fl_start_o      (fl_start),
      .fl_end_o        (fl_end),
      .fl_data_o       (fl_data),
      .fl_fault_o      (fl_fault),
      .fl_taken_o      (fl_taken),
      .fl_target_o     (fl_target),
      .fl_loop_end_o   (fl_loop_end),
      .fq_count_i      (fq_count),
      .hwl_arm_i       (hwl_arm),
      .hwl_start_i     (hwl_start),
      .hwl_last_i      (hwl_last),
      .hwl_edge_o      (hwl_edge),
      .hwl_undo_o      (hwl_undo),
      .lk_cand_o       (lk_cand),
      .lk_sel_o        (lk_sel),
      .lk_line_o       (lk_line),
      .lk_fire_o       (lk_fire),
      .lk_hit_i        (lk_hit),
      .lb_f2_kill_o    (lb_f2_kill),
      .lb_f2_wdata_o   (lb_f2_wdata),
      .lb_f2_hit_i     (lb_f2_hit),
      .lb_f2_rdata_i   (lb_f2_rdata),
      .pmp_line_o      (pmp_fetch_line),
      .pmp_allow_i     (pmp_fetch_allow),
      .itcm_read_o     (itcm_read)
  );

  // Loop buffer: lookup of fetch's F1 candidates, line data in F2. The debug read port waits for
  // the debug module. PMP does not enter the buffer: every fetch, hit or not, is checked on its
  // F1 address, so f2_fault_i (a line the buffer must neither use nor allocate) stays 0; fault
  // lines of the non-executable regions and of AXI space never reach it.
  od_loop_buffer #(
      .Cfg      (Cfg),
      .NumLookup(6)
  ) u_loop_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_mode_i),
      .lk_cand_i   (lk_cand),
      .lk_sel_i    (lk_sel),
      .lk_line_i   (lk_line),
      .lk_fire_i   (lk_fire),
      .lk_hit_o    (lk_hit),
      .f2_kill_i   (lb_f2_kill),
      .f2_fault_i  (1'b0),
      .f2_wdata_i  (lb_f2_wdata),
      .f2_hit_o    (lb_f2_hit),
      .f2_rdata_o  (lb_f2_rdata),
      .hwl_arm_i   (hwl_arm),
      .hwl_start_i (hwl_start),
      .hwl_last_i  (hwl_last),
      .lock_mode_i (lb_lock_mode),
      .unlock_all_i(lb_unlock_all),
      .inval_all_i (lb_inval),
      .dbg_req_i   (1'b0),
      .dbg_set_i   ('0),
      .dbg_way_i   ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .dbg_valid_o (),
      .dbg_line_o  (),
      .dbg_v_o     (),
      .dbg_e_o     (),
      .dbg_l_o     (),
      .dbg_data_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .evt_hit_o   (lb_hit_evt)
  );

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
      .fq_count_o   (fq_count),
      .flush_i      (redirect_trap.valid || redirect_br.valid),
      .bundle_o     (bundle),
      .consume_i    (consume)
  );

  // -----------------------------------------------------------------------------------------------
  // D stage
  // -----------------------------------------------------------------------------------------------
  od_core_id #(
      .Cfg(Cfg)
  ) u_id (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bundle_i     (bundle),
      .consume_o    (consume),
      .umode_i      (priv == 2'b00),
      .e1_hold_i    (stall_e1),
      .e2_hold_i    (stall_e2),
      .flush_i      (flush),
      .iss_kill_i   (flush || mispredict),
      .pipe_empty_i (pipe_empty),
      .serial_busy_i(serial_busy),
      .e1_wr_ok_i   (e1_wr_ok),
      .e1_kill_i    (e1_kill),
      .rf_we_i      (rf_we),
      .rf_waddr_i   (rf_waddr),
      .rf_wdata_i   (rf_wdata),
      .d_valid_o    (d_valid),
      .d_rec_o      (d_rec),
      .ev_dual_o    (ev_dual),
      .ev_stall_o   (ev_stall)
  );

  // -----------------------------------------------------------------------------------------------
  // E1 stage
  // -----------------------------------------------------------------------------------------------
  od_core_ex #(
      .Cfg(Cfg)
  ) u_ex (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .d_valid_i      (d_valid),
      .d_rec_i        (d_rec),
      .stall_e1_i     (stall_e1),
      .stall_e2_i     (stall_e2),
      .flush_i        (flush),
      .w_valid_i      (w_valid),
      .w_rec_i        (w_rec),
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
      .csr_rd_req_o   (csr_rd_req),
      .csr_rd_we_o    (csr_rd_we),
      .csr_rdata_i    (csr_rdata),
      .csr_illegal_i  (csr_illegal),
      .lsu_req_o      (lsu_req),
      .lsu_pred_off_o (lsu_pred_off),
      .mul_valid_o    (mul_valid),
      .mul_result_o   (mul_result),
      .mac_req_o      (mac_req),
      .mac_pred_off_o (mac_pred_off),
      .mac_pr_dflags_i(mac_pr_dflags),
      .div_wait_o     (div_wait),
      .e1_valid_o     (e1_valid),
      .e1_serial_o    (e1_serial),
      .e1_wr_ok_o     (e1_wr_ok),
      .e1_kill_o      (e1_kill),
      .mispredict_o   (mispredict),
      .redirect_br_o  (redirect_br),
      .bp_update_o    (bp_update_br),
      .e2_valid_o     (e2_valid),
      .e2_rec_o       (e2_rec)
  );

  // -----------------------------------------------------------------------------------------------
  // E2 and W stages
  // -----------------------------------------------------------------------------------------------
  od_core_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .e2_valid_i      (e2_valid),
      .e2_rec_i        (e2_rec),
      .lsu_rsp_i       (lsu_rsp),
      .mul_valid_i     (mul_valid),
      .mul_result_i    (mul_result),
      .mac_valid_i     (mac_e2_valid),
      .mac_result_i    (mac_result),
      .mac_v_i         (mac_dflags.v),
      .mac_acc_we_i    (mac_acc_we),
      .mac_acc_wdata_i (mac_acc_wdata),
      .stall_e2_i      (stall_e2),
      .stall_w_i       (stall_w),
      .flush_i         (flush),
      .w_valid_o       (w_valid),
      .w_rec_o         (w_rec),
      .w_serial_o      (w_serial),
      .rf_we_o         (rf_we),
      .rf_waddr_o      (rf_waddr),
      .rf_wdata_o      (rf_wdata),
      .sf_we_o         (sf_we),
      .sf_idx_o        (sf_idx),
      .sf_val_o        (sf_val),
      .df_we_o         (df_we),
      .df_waddr_o      (df_waddr),
      .df_flags_o      (df_flags),
      .sflags_i        (sflags),
      .csr_wr_o        (csr_wr),
      .trap_req_o      (trap_req),
      .refetch_o       (refetch),
      .refetch_pc_o    (refetch_pc),
      .trap_pc_i       ({mtvec[31:2], 2'b00}),
      .mepc_i          (mepc),
      .hw_e2_end_pc_o  (hw_e2_end_pc),
      .hw_w_load_o     (hw_w_load),
      .hw_commit_o     (hw_commit),
      .hw_taken_o      (hw_taken),
      .hw_mark_o       (hw_mark),
      .hw_lp_valid_o   (hw_lp_valid),
      .hw_lp_lid_o     (hw_lp_lid),
      .hw_lp_end_o     (hw_lp_end),
      .hw_lp_count_o   (hw_lp_count),
      .hw_lbctl_valid_o(hw_lbctl_valid),
      .hw_lbctl_op_o   (hw_lbctl_op),
      .hw_next_pc_i    (hw_next_pc),
      .hw_kill_young_i (hw_kill_young),
      .hw_redirect_i   (hw_redirect),
      .lsu_commit_o    (lsu_commit),
      .mac_commit_o    (mac_commit),
      .bp_update_o     (bp_update_w),
      .csr_rb_o        (csr_rb),
      .csr_rdata_i     (csr_rdata),
      .instret_inc_o   (instret_inc),
      .retire_o        (retire_o)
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
      .gpr_we_i    (df_we),
      .gpr_waddr_i (df_waddr),
      .gpr_dflags_i(df_flags),
      .csr_rd_req_i(csr_rd_req),
      .csr_rd_rsp_o(csr_unit_rsp[0]),
      .csr_wr_i    (csr_wr),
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
      .fl_result_o (fl_result)
  );

  // -----------------------------------------------------------------------------------------------
  // Load-store unit
  // -----------------------------------------------------------------------------------------------
  od_lsu #(
      .Cfg         (Cfg),
      .dtcm_req_t  (dtcm_req_t),
      .dtcm_rsp_t  (dtcm_rsp_t),
      .itcm_req_t  (itcm_req_t),
      .itcm_rsp_t  (itcm_rsp_t),
      .biu_ld_req_t(biu_ld_req_t),
      .biu_ld_rsp_t(biu_ld_rsp_t),
      .biu_st_req_t(biu_st_req_t)
  ) u_lsu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .e1_adv_i         (!stall_e1),
      .e2_adv_i         (!stall_e2),
      .w_adv_i          (!stall_w),
      .kill_e1_i        (flush),
      .kill_e2_i        (flush),
      .commit_i         (lsu_commit),
      .e1_pred_off_i    (lsu_pred_off),
      .e1_hold_o        (lsu_e1_hold),
      .e2_hold_o        (lsu_e2_hold),
      .req_i            (lsu_req),
      .rsp_o            (lsu_rsp),
      .csr_rd_req_i     (csr_rd_req),
      .csr_rd_rsp_o     (csr_unit_rsp[1]),
      .csr_wr_i         (csr_wr),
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
      .pmp_x_req_o      (pmp_x_req),
      .pmp_y_req_o      (pmp_y_req),
      .pmp_x_allow_i    (pmp_x_allow),
      .pmp_y_allow_i    (pmp_y_allow)
  );

  // -----------------------------------------------------------------------------------------------
  // Physical memory protection: one entry file for the fetch check (F1 line, registered into F2
  // by od_fetch) and the two data checks (E2 registers of od_lsu); CSRs through od_csr
  // -----------------------------------------------------------------------------------------------
  od_pmp_pkg::od_pmp_fetch_req_t pmp_fetch_req;

  assign pmp_fetch_req.valid = 1'b1;
  assign pmp_fetch_req.addr  = pmp_fetch_line;

  od_pmp #(
      .Cfg    (Cfg),
      .NumData(2)
  ) u_pmp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .csr_rd_req_i (csr_rd_req),
      .csr_rd_rsp_o (csr_unit_rsp[4]),
      .csr_wr_i     (csr_wr),
      .priv_i       (priv),
      .fetch_req_i  (pmp_fetch_req),
      .fetch_allow_o(pmp_fetch_allow),
      .data_req_i   ({pmp_y_req, pmp_x_req}),
      .data_allow_o ({pmp_y_allow, pmp_x_allow})
  );

  // -----------------------------------------------------------------------------------------------
  // MAC unit (slot 1): accumulators, their CSRs and V flags, the accumulator predicate port
  // -----------------------------------------------------------------------------------------------
  // The in-flight write masks serve nothing here: the predicate interlock uses the decoded
  // accumulator writes of the E1 record (registered in the scoreboard), and no accumulator data
  // hazard stalls. busy_o and ss_acc_o are for the shadow stack, not built yet; until then its
  // restore is tied off.
  od_mac #(
      .Cfg(Cfg)
  ) u_mac (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_mode_i),
      .e1_adv_i     (!stall_e1),
      .e2_adv_i     (!stall_e2),
      .w_adv_i      (!stall_w),
      .kill_e1_i    (e1_kill[1]),
      .kill_e2_i    (flush),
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
      .csr_rd_req_i (csr_rd_req),
      .csr_rd_rsp_o (csr_unit_rsp[2]),
      .csr_wr_i     (csr_wr),
      .acc_v_o      (acc_v),
      /* verilator lint_off PINCONNECTEMPTY */
      .ss_acc_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .ss_restore_i (1'b0),
      .ss_acc_i     ('0),
      .ss_v_i       ('0)
  );

  // -----------------------------------------------------------------------------------------------
  // Hardware loops. Rebuild of the fetch-side state when a registered redirect reaches F1: the
  // marks of the E2 and W instructions that survive this cycle (not flushed from W, and for W not
  // leaving it; W is only held by a WFI).
  // -----------------------------------------------------------------------------------------------
  logic e2_old_s;  // slot of the older E2 instruction
  logic w_old_s;  // slot of the older W instruction

  assign rb_valid = redirect_trap.valid || redirect_br.valid;
  assign e2_old_s = e2_valid[1] && e2_rec[1].older;
  assign w_old_s  = w_valid[1] && w_rec[1].ins.older;

  // The loop buffer is invalidated by LBCTL and odlbctl (od_hwloop) and by a committing FENCE.I
  // (serializing, so the older W instruction), whose refetch must see the ITCM as the stores
  // before it left it; the clear takes effect at the end of the commit cycle, before the refetch
  // reaches F1.
  assign lb_inval = lb_inval_all || (hw_commit[0] && w_rec[w_old_s].ins.fencei);

  always_comb begin : p_rb_marks
    rb_marks[0] = (e2_valid[e2_old_s] && !flush) ? e2_rec[e2_old_s].loop_end : '0;
    rb_marks[1] = (e2_valid[!e2_old_s] && !flush) ? e2_rec[!e2_old_s].loop_end : '0;
    rb_marks[2] = (w_valid[w_old_s] && !flush && stall_w) ? w_rec[w_old_s].ins.loop_end : '0;
    rb_marks[3] = (w_valid[!w_old_s] && !flush && stall_w) ? w_rec[!w_old_s].ins.loop_end : '0;
  end

  od_hwloop #(
      .Cfg(Cfg)
  ) u_hwloop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hwl_arm_o      (hwl_arm),
      .hwl_start_o    (hwl_start),
      .hwl_last_o     (hwl_last),
      .hwl_edge_i     (hwl_edge),
      .hwl_undo_i     (hwl_undo),
      .rb_valid_i     (rb_valid),
      .rb_marks_i     (rb_marks),
      .e2_end_pc_i    (hw_e2_end_pc),
      .w_load_i       (hw_w_load),
      .w_commit_i     (hw_commit),
      .w_taken_i      (hw_taken),
      .w_mark_i       (hw_mark),
      .w_lp_valid_i   (hw_lp_valid),
      .w_lp_lid_i     (hw_lp_lid),
      .w_lp_end_i     (hw_lp_end),
      .w_lp_count_i   (hw_lp_count),
      .w_lbctl_valid_i(hw_lbctl_valid),
      .w_lbctl_op_i   (hw_lbctl_op),
      .csr_rd_req_i   (csr_rd_req),
      .csr_rd_rsp_o   (csr_unit_rsp[3]),
      .csr_wr_i       (csr_wr),
      /* verilator lint_off PINCONNECTEMPTY */
      .cm_edge_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .cm_next_pc_o   (hw_next_pc),
      .cm_kill_young_o(hw_kill_young),
      .cm_redirect_o  (hw_redirect),
      .lb_lock_mode_o (lb_lock_mode),
      .lb_unlock_all_o(lb_unlock_all),
      .lb_inval_all_o (lb_inval_all)
  );

  // -----------------------------------------------------------------------------------------------
  // CSRs and trap unit
  // -----------------------------------------------------------------------------------------------
  logic [NUM_HPM-1:0] hpm_d;
  logic [NUM_HPM-1:0] hpm_q;

  always_comb begin : p_hpm
    hpm_d                  = '0;
    hpm_d[HPM_ITCM_READ]   = itcm_read;
    hpm_d[HPM_LB_HIT]      = lb_hit_evt;
    hpm_d[HPM_DUAL_ISSUE]  = ev_dual && !flush && !mispredict;
    hpm_d[HPM_MISPREDICT]  = mispredict;
    hpm_d[HPM_BANK_CONFL]  = evt_bank_conflict_i;
    hpm_d[HPM_STOLEN_SLOT] = evt_stolen_slot_i;
    hpm_d[HPM_INTERLOCK]   = ev_stall;
  end

  // event pulses are registered: od_csr adds them with incrementers on register inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_hpm_q
    if (!rst_ni) begin
      hpm_q <= '0;
    end else begin
      hpm_q <= hpm_d;
    end
  end

  od_csr #(
      .Cfg   (Cfg),
      .NumRsp(5)
  ) u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hart_id_i     (hart_id_i),
      .rd_req_i      (csr_rd_req),
      .rd_we_i       (csr_rd_we),
      .unit_rsp_i    (csr_unit_rsp),
      .rdata_o       (csr_rdata),
      .illegal_o     (csr_illegal),
      .wr_i          (csr_wr),
      .trap_enter_i  (trap_enter),
      .trap_mcause_i (trap_mcause),
      .trap_mepc_i   (trap_mepc),
      .trap_mtval_i  (trap_mtval),
      .trap_mret_i   (trap_mret),
      .instret_inc_i (instret_inc),
      .hpm_event_i   (hpm_q),
      .irq_software_i(1'b0),
      .irq_timer_i   (1'b0),
      .irq_external_i(1'b0),
      .priv_o        (priv),
      // mstatus.MIE is for the interrupt controller, not built yet
      /* verilator lint_off PINCONNECTEMPTY */
      .mstatus_mie_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .mtvec_o       (mtvec),
      .mepc_o        (mepc),
      .irq_wake_o    (irq_wake),
      .static_pred_o (static_pred)
  );

  od_trap #(
      .Cfg(Cfg)
  ) u_trap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .trap_req_i   (trap_req),
      .refetch_i    (refetch),
      .refetch_pc_i (refetch_pc),
      .priv_i       (priv),
      .mtvec_i      (mtvec),
      .mepc_i       (mepc),
      .irq_wake_i   (irq_wake),
      .trap_enter_o (trap_enter),
      .trap_mcause_o(trap_mcause),
      .trap_mepc_o  (trap_mepc),
      .trap_mtval_o (trap_mtval),
      .trap_mret_o  (trap_mret),
      .flush_o      (flush),
      .redirect_o   (redirect_trap),
      .wfi_stall_o  (wfi_stall),
      .sleep_o      (sleep_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_stall_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!stall_w || stall_e2) && (!stall_e2 || stall_e1))
  else $error("od_core: stage holds out of order");
  a_issue_only_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (d_valid != '0) |-> !stall_e1)
  else $error("od_core: issue into a held E1");
  a_serial_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((d_valid[0] && d_rec[0].dec.serial) || (d_valid[1] && d_rec[1].dec.serial)) |->
    pipe_empty)
  else $error("od_core: serializing instruction issued into a busy pipeline");
  a_redirects_exclusive_d :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (redirect_trap.valid || redirect_br.valid) |-> !bundle[0].valid)
  else $error("od_core: bundle presented while a redirect is in F1");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
