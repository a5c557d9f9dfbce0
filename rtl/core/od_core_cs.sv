// od_core_cs: control and status of the core. od_csr (CSR file and counters), od_trap (traps,
// interrupt sequences, shadow stack), od_pmp (fetch check of the F1 line, the four data checks of
// the LSU's E2 accesses) and od_core_dbg (halted state, debug PC and resume redirect, the debug
// multiplexers of the register write ports and of the CSR bus), with the event registers.
// Latency: as its units; the event pulses are registered once before od_csr adds them.
// Handshakes: interrupt candidate, claim and complete as in doc/irq.rst; debug run control and
// register access of a halted core as in doc/debug.rst.
module od_core_cs
  import od_pkg::*;
  import od_core_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             dbg_rf_req_t = od_dbg_pkg::od_dbg_rf_req_t,
    parameter type             dbg_rf_rsp_t = od_dbg_pkg::od_dbg_rf_rsp_t,
    parameter type             dbg_pc_wr_t  = od_dbg_pkg::od_dbg_pc_wr_t
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // Event pulses, the PMP fetch line and the E2/W occupancy (event and drain logic)
    input line_addr_t pmp_fetch_line_i,  // F1 line for the fetch check
    input logic itcm_read_i,  // event: ITCM read this cycle
    input logic lb_hit_evt_i,  // event: loop-buffer hit this cycle
    input logic ev_dual_i,  // event: two instructions issue
    input logic mispredict_i,  // E1 mispredict (event)
    input logic lp_kill_i,  // E1 loop-setup kill of D (event mask)
    input logic evt_bank_conflict_i,  // a TCM request lost its bank this cycle
    input logic evt_stolen_slot_i,  // a forced slave slot this cycle
    input od_icache_pkg::od_ic_evt_t ic_evt_i,  // instruction cache events this cycle
    input logic ev_stall_i,  // event: D interlock
    input logic w_serial_i,  // a serializing instruction is in W
    input logic [NUM_SLOT-1:0] e2_valid_i,  // E2 slot valid
    input od_e2_rec_t [NUM_SLOT-1:0] e2_rec_i,  // E2 records
    // Debug glue (od_core_dbg)
    output od_csr_rd_req_t csr_rd_req_o,  // to od_csr and the CSR units
    output od_csr_wr_t csr_wr_o,  // broadcast to od_csr and the units
    input logic [31:0] boot_addr_i,  // first fetch address
    output logic dbg_halted_o,  // halted (register)
    input logic pipe_empty_i,  // E1, E2 and W are empty
    input logic vec_valid_i,  // handler redirect of a vector read
    input word_t vec_pc_i,  // handler address (held register)
    input logic dbg_ebreak_i,  // an EBREAK in W halts (no commit)
    input dbg_pc_wr_t dbg_dpc_wr_i,  // new next PC
    input dbg_rf_req_t dbg_gpr_req_i,  // GPR read or write
    output dbg_rf_rsp_t dbg_gpr_rsp_o,  // its value
    input word_t dbg_gpr_rdata_i,  // read port 0 of od_regfile
    input dbg_rf_req_t dbg_fpr_req_i,  // FPR read or write
    output dbg_rf_rsp_t dbg_fpr_rsp_o,  // its value
    input word_t dbg_fpr_rdata_i,  // read port 0 of od_fpr_file
    input logic [2:0] w_rf_we_i,  // slot 0, slot 1, rd_y
    input reg_idx_t [2:0] w_rf_waddr_i,  // register
    input word_t [2:0] w_rf_wdata_i,  // value
    output logic [2:0] rf_we_o,  // to od_regfile
    output reg_idx_t [2:0] rf_waddr_o,  // GPR write address per port
    output word_t [2:0] rf_wdata_o,  // TODO rf_wdata
    input logic [2:0] w_df_we_i,  // in program order
    input reg_idx_t [2:0] w_df_waddr_i,  // register
    input od_dflags_t [2:0] w_df_flags_i,  // its flags
    output logic [2:0] df_we_o,  // to od_branch_file
    output reg_idx_t [2:0] df_waddr_o,  // dynamic-flag write register per port
    output od_dflags_t [2:0] df_flags_o,  // TODO df_flags
    input logic w_fl_we_i,  // FLW commits
    input reg_idx_t w_fl_waddr_i,  // its FPR
    input word_t w_fl_wdata_i,  // its data
    output logic fl_we_o,  // to od_fpr_file
    output reg_idx_t fl_waddr_o,  // FPR load write address
    output word_t fl_wdata_o,  // TODO fl_wdata
    input od_csr_rd_req_t e1_csr_rd_req_i,  // od_core_ex read request
    input logic e1_csr_rd_we_i,  // it also writes
    input od_pkg::od_csr_rd_req_t dbg_csr_rd_req_i,  // CSR read and legality check
    input logic dbg_csr_rd_we_i,  // the access writes
    input od_csr_wr_t w_csr_wr_i,  // od_core_wb committed write
    input od_pkg::od_csr_wr_t dbg_csr_wr_i,  // CSR write broadcast
    // CSRs (od_csr)
    output logic [1:0] priv_o,  // 11 machine, 00 user
    input logic [31:0] hart_id_i,  // mhartid
    output word_t csr_rdata_o,  // merged read data
    output logic csr_illegal_o,  // the access is illegal
    output logic dbg_csr_illegal_o,  // illegal with machine privilege
    input logic [1:0] instret_inc_i,  // instructions retiring
    input logic fs_dirty_i,  // FP state written at W
    output logic fs_off_o,  // FS is Off
    input logic irq_msip_i,  // mip.MSIP (registered)
    input logic irq_mtip_i,  // mip.MTIP (registered)
    input logic irq_meip_i,  // mip.MEIP (registered)
    output logic irq_msie_o,  // mie.MSIE
    output logic irq_mtie_o,  // mie.MTIE
    output logic irq_meie_o,  // mie.MEIE
    output word_t mtvec_o,  // exception entry address
    output logic static_pred_o,  // odcfg[0]
    input od_csr_rd_rsp_t csr_bf_rsp_i,  // CSR read response of the branch file
    input od_csr_rd_rsp_t csr_lsu_rsp_i,  // CSR read response of the LSU
    input od_csr_rd_rsp_t csr_mac_rsp_i,  // CSR read response of the MAC unit
    input od_csr_rd_rsp_t csr_loop_rsp_i,  // CSR read response of the hardware loops
    input od_csr_rd_rsp_t csr_fpu_rsp_i,  // CSR read response of the FPU
    input od_csr_rd_rsp_t csr_ic_rsp_i,  // CSR read response of the instruction cache
    // Physical memory protection (od_pmp)
    input logic [1:0] pmp_fetch_priv_i,  // privilege of the fetch (od_fetch)
    output logic [1:0] pmp_fetch_allow_o,  // [k]: bytes 4k..4k+3 may be executed
    input od_pmp_pkg::od_pmp_data_req_t pmp_yu_req_i,  // address, size, store, valid per port
    input od_pmp_pkg::od_pmp_data_req_t pmp_xu_req_i,  // address, size, store, valid per port
    input od_pmp_pkg::od_pmp_data_req_t pmp_y_req_i,  // address, size, store, valid per port
    input od_pmp_pkg::od_pmp_data_req_t pmp_x_req_i,  // address, size, store, valid per port
    output logic pmp_yu_allow_o,  // the access may be performed
    output logic pmp_xu_allow_o,  // the access may be performed
    output logic pmp_y_allow_o,  // the access may be performed
    output logic pmp_x_allow_o,  // the access may be performed
    // Trap unit (od_trap)
    output logic flush_o,  // kill everything younger than W
    output logic irq_kill_o,  // take: kill D and E1 this cycle
    input od_trap_req_t trap_req_i,  // exception, MRET, WFI of W (pc also
    input logic refetch_i,  // refetch after commit (FENCE.I, loop)
    input word_t refetch_pc_i,  // PC of the next instruction
    input logic [NUM_SLOT-1:0] w_valid_i,  // W holds an instruction
    input logic stall_e2_i,  // E2 advances this cycle (not held)
    input logic stall_w_i,  // W advances this cycle (not held)
    input logic w_retire_i,  // an instruction leaves W (any outcome)
    input word_t w_next_pc_i,  // next PC after the youngest leaving W
    output od_pkg::word_t dbg_dpc_o,  // PC of the next instruction
    input logic vec_done_i,  // fetch read the vector word (F2)
    input logic dbg_halt_req_i,  // stop issue, drain, halt (register-based)
    input logic irq_req_i,  // the candidate is above level/thresh
    input logic dbg_irq_mask_i,  // take no interrupt
    input logic irq_cand_valid_i,  // a candidate is presented (registered)
    input od_irq_pkg::irq_id_t irq_cand_id_i,  // candidate ID (registered)
    input od_irq_pkg::irq_prio_t irq_cand_prio_i,  // candidate priority (registered)
    output logic irq_claim_o,  // claim of irq_claim_id_o
    output od_irq_pkg::irq_id_t irq_claim_id_o,  // ID whose handler is entered
    output logic irq_complete_o,  // complete of irq_complete_id_o
    output od_irq_pkg::irq_id_t irq_complete_id_o,  // ID whose handler returns
    output od_irq_pkg::irq_prio_t irq_level_o,  // odlevel
    output od_irq_pkg::irq_prio_t irq_thresh_o,  // odthresh
    output od_redirect_t redirect_trap_o,  // registered redirect to F1
    output logic wfi_stall_o,  // hold W: WFI waits for an interrupt
    output logic sleep_o,  // waiting in WFI (registered)
    output logic issue_hold_o,  // D must not issue (register)
    output logic intr_mark_o,  // mark the next record leaving W
    output logic intr_ovf_o,  // ... as an overflow trap
    output od_irq_pkg::irq_id_t intr_id_o,  // ... with this ID (or the chained one)
    output od_irq_pkg::irq_prio_t intr_prio_o,  // ... and priority
    output logic mret_chain_o,  // the MRET in W chains (tail_chain)
    output logic mret_ufl_o,  // the MRET in W traps: cause 25, tval 0
    output word_t mret_next_pc_o,  // next PC of the MRET in W (mepc, the
    input od_ss_ctx_t ctx_i,  // committed context
    output logic ctx_restore_o,  // load ctx_o at the end of this cycle
    output od_ss_ctx_t ctx_rst_o,  // context to restore
    output logic ctx_clear_o  // clear both loop counts and lock mode
);

  import od_isa_pkg::*;
  import od_mac_pkg::od_mac_req_t;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_core_cs: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Signals between the units
  // -----------------------------------------------------------------------------------------------
  logic                 csr_rd_we;
  logic                 trap_enter;
  word_t                trap_mcause;
  word_t                trap_mepc;
  word_t                trap_mtval;
  logic                 trap_mret;
  logic                 irq_enter;
  logic                 irq_return;
  logic                 irq_chain;
  word_t                irq_mepc;
  word_t                irq_mcause;
  logic           [1:0] irq_priv;
  logic                 irq_mpie;
  logic           [1:0] irq_mpp;
  logic                 mstatus_mie;
  logic                 mstatus_mpie;
  logic           [1:0] mstatus_mpp;
  word_t                mcause;
  word_t                mepc;
  logic                 irq_wake;
  logic                 arch_pc_wr;
  logic                 dbg_resume;

  // CSR read responses: [0] branch file, [1] LSU, [2] MAC, [3] loops, [4] trap,
  // [5] FPU, [6] PMP, [7] instruction cache (od_dsp_top)
  od_csr_rd_rsp_t [7:0] csr_unit_rsp;
  od_csr_rd_rsp_t       csr_trap_rsp;
  od_csr_rd_rsp_t       csr_pmp_rsp;

  assign csr_unit_rsp[0] = csr_bf_rsp_i;
  assign csr_unit_rsp[1] = csr_lsu_rsp_i;
  assign csr_unit_rsp[2] = csr_mac_rsp_i;
  assign csr_unit_rsp[3] = csr_loop_rsp_i;
  assign csr_unit_rsp[4] = csr_trap_rsp;
  assign csr_unit_rsp[5] = csr_fpu_rsp_i;
  assign csr_unit_rsp[6] = csr_pmp_rsp;
  assign csr_unit_rsp[7] = csr_ic_rsp_i;

  // -----------------------------------------------------------------------------------------------
  // Physical memory protection: one entry file for the fetch check (F1 line, registered into F2
  // by od_fetch) and the four data checks (E2 registers of od_lsu: the X or single access and the
  // Y half, each with the upper halfword of a 32-bit DTCM load); CSRs through od_csr
  // -----------------------------------------------------------------------------------------------
  od_pmp_pkg::od_pmp_fetch_req_t pmp_fetch_req;

  assign pmp_fetch_req.valid = 1'b1;
  assign pmp_fetch_req.addr  = pmp_fetch_line_i;

  od_pmp #(
      .Cfg    (Cfg),
      .NumData(4)
  ) u_pmp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .csr_rd_req_i (csr_rd_req_o),
      .csr_rd_rsp_o (csr_pmp_rsp),
      .csr_wr_i     (csr_wr_o),
      .priv_i       (priv_o),
      .fetch_priv_i (pmp_fetch_priv_i),
      .fetch_req_i  (pmp_fetch_req),
      .fetch_allow_o(pmp_fetch_allow_o),
      .data_req_i   ({pmp_yu_req_i, pmp_xu_req_i, pmp_y_req_i, pmp_x_req_i}),
      .data_allow_o ({pmp_yu_allow_o, pmp_xu_allow_o, pmp_y_allow_o, pmp_x_allow_o})
  );
  // -----------------------------------------------------------------------------------------------
  // CSRs and trap unit
  // -----------------------------------------------------------------------------------------------
  logic [NUM_HPM-1:0] hpm_d;
  logic [NUM_HPM-1:0] hpm_q;

  always_comb begin : p_hpm
    hpm_d                    = '0;
    hpm_d[HPM_ITCM_READ]     = itcm_read_i;
    hpm_d[HPM_LB_HIT]        = lb_hit_evt_i;
    hpm_d[HPM_DUAL_ISSUE]    = ev_dual_i && !flush_o && !mispredict_i && !lp_kill_i && !irq_kill_o;
    hpm_d[HPM_MISPREDICT]    = mispredict_i;
    hpm_d[HPM_BANK_CONFL]    = evt_bank_conflict_i;
    hpm_d[HPM_STOLEN_SLOT]   = evt_stolen_slot_i;
    hpm_d[HPM_INTERLOCK]     = ev_stall_i;
    hpm_d[HPM_IC_HIT]        = ic_evt_i.hit;
    hpm_d[HPM_IC_MISS]       = ic_evt_i.miss;
    hpm_d[HPM_IC_MISS_CYCLE] = ic_evt_i.miss_cycle;
    hpm_d[HPM_IC_PREFETCH]   = ic_evt_i.prefetch;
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
      .NumRsp(8)
  ) u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hart_id_i     (hart_id_i),
      .rd_req_i      (csr_rd_req_o),
      .rd_we_i       (csr_rd_we),
      .unit_rsp_i    (csr_unit_rsp),
      .rdata_o       (csr_rdata_o),
      .illegal_o     (csr_illegal_o),
      .illegal_m_o   (dbg_csr_illegal_o),
      .wr_i          (csr_wr_o),
      .trap_enter_i  (trap_enter),
      .trap_mcause_i (trap_mcause),
      .trap_mepc_i   (trap_mepc),
      .trap_mtval_i  (trap_mtval),
      .trap_mret_i   (trap_mret),
      .irq_enter_i   (irq_enter),
      .irq_return_i  (irq_return),
      .irq_chain_i   (irq_chain),
      .irq_mepc_i    (irq_mepc),
      .irq_mcause_i  (irq_mcause),
      .irq_priv_i    (irq_priv),
      .irq_mpie_i    (irq_mpie),
      .irq_mpp_i     (irq_mpp),
      .instret_inc_i (instret_inc_i),
      .hpm_event_i   (hpm_q),
      .fs_dirty_i    (fs_dirty_i),
      .fs_off_o      (fs_off_o),
      .irq_software_i(irq_msip_i),
      .irq_timer_i   (irq_mtip_i),
      .irq_external_i(irq_meip_i),
      .priv_o        (priv_o),
      .mstatus_mie_o (mstatus_mie),
      .mstatus_mpie_o(mstatus_mpie),
      .mstatus_mpp_o (mstatus_mpp),
      .mcause_o      (mcause),
      .msie_o        (irq_msie_o),
      .mtie_o        (irq_mtie_o),
      .meie_o        (irq_meie_o),
      .mtvec_o       (mtvec_o),
      .mepc_o        (mepc),
      .irq_wake_o    (irq_wake),
      .static_pred_o (static_pred_o)
  );
  // Occupancy of E2 and W for the interrupt drain, from the stage registers
  logic serial_e2w;

  assign serial_e2w = w_serial_i || (e2_valid_i[0] && e2_rec_i[0].serial) ||
                      (e2_valid_i[1] && e2_rec_i[1].serial);

  od_trap #(
      .Cfg(Cfg)
  ) u_trap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .trap_req_i    (trap_req_i),
      .refetch_i     (refetch_i),
      .refetch_pc_i  (refetch_pc_i),
      .serial_e2w_i  (serial_e2w),
      .e2_any_i      (e2_valid_i != '0),
      .w_any_i       (w_valid_i != '0),
      .e2_adv_i      (!stall_e2_i),
      .w_adv_i       (!stall_w_i),
      .w_retire_i    (w_retire_i),
      .w_next_pc_i   (w_next_pc_i),
      .pc_wr_i       (arch_pc_wr),
      .pc_wr_pc_i    (dbg_dpc_o),
      .dbg_resume_i  (dbg_resume),
      .vec_done_i    (vec_done_i),
      .vec_valid_i   (vec_valid_i),
      .vec_pc_i      (vec_pc_i),
      .priv_i        (priv_o),
      .mtvec_i       (mtvec_o),
      .mepc_i        (mepc),
      .irq_wake_i    (irq_wake || dbg_halt_req_i),
      .mstatus_mie_i (mstatus_mie),
      .mstatus_mpie_i(mstatus_mpie),
      .mstatus_mpp_i (mstatus_mpp),
      .mcause_i      (mcause),
      .msie_i        (irq_msie_o),
      .mtie_i        (irq_mtie_o),
      .meie_i        (irq_meie_o),
      .trap_enter_o  (trap_enter),
      .trap_mcause_o (trap_mcause),
      .trap_mepc_o   (trap_mepc),
      .trap_mtval_o  (trap_mtval),
      .trap_mret_o   (trap_mret),
      .irq_enter_o   (irq_enter),
      .irq_return_o  (irq_return),
      .irq_chain_o   (irq_chain),
      .irq_mepc_o    (irq_mepc),
      .irq_mcause_o  (irq_mcause),
      .irq_priv_o    (irq_priv),
      .irq_mpie_o    (irq_mpie),
      .irq_mpp_o     (irq_mpp),
      .csr_rd_req_i  (csr_rd_req_o),
      .csr_rd_rsp_o  (csr_trap_rsp),
      .csr_wr_i      (csr_wr_o),
      .irq_req_i     (irq_req_i && !dbg_irq_mask_i),
      .cand_valid_i  (irq_cand_valid_i && !dbg_irq_mask_i),
      .cand_id_i     (irq_cand_id_i),
      .cand_prio_i   (irq_cand_prio_i),
      .claim_o       (irq_claim_o),
      .claim_id_o    (irq_claim_id_o),
      .complete_o    (irq_complete_o),
      .complete_id_o (irq_complete_id_o),
      .level_o       (irq_level_o),
      .thresh_o      (irq_thresh_o),
      .flush_o       (flush_o),
      .redirect_o    (redirect_trap_o),
      .wfi_stall_o   (wfi_stall_o),
      .sleep_o       (sleep_o),
      .irq_kill_o    (irq_kill_o),
      .issue_hold_o  (issue_hold_o),
      .intr_mark_o   (intr_mark_o),
      .intr_ovf_o    (intr_ovf_o),
      .intr_id_o     (intr_id_o),
      .intr_prio_o   (intr_prio_o),
      .mret_chain_o  (mret_chain_o),
      .mret_ufl_o    (mret_ufl_o),
      .mret_next_pc_o(mret_next_pc_o),
      .ctx_i         (ctx_i),
      .ctx_restore_o (ctx_restore_o),
      .ctx_o         (ctx_rst_o),
      .ctx_clear_o   (ctx_clear_o)
  );
  // -----------------------------------------------------------------------------------------------
  // Debug: halted state, debug PC and resume redirect, and the multiplexers of the register
  // write ports, the CSR read port and the CSR write broadcast. Interrupts are masked at od_trap's
  // request and candidate inputs; a halt request wakes a WFI (its irq_wake_i).
  // -----------------------------------------------------------------------------------------------
  od_core_dbg #(
      .Cfg     (Cfg),
      .rf_req_t(dbg_rf_req_t),
      .rf_rsp_t(dbg_rf_rsp_t),
      .pc_wr_t (dbg_pc_wr_t)
  ) u_dbg (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .boot_addr_i     (boot_addr_i),
      .halt_req_i      (dbg_halt_req_i),
      .halted_o        (dbg_halted_o),
      .pipe_empty_i    (pipe_empty_i),
      .entry_busy_i    (issue_hold_o),
      .redirect_trap_i (redirect_trap_o),
      .resume_o        (dbg_resume),
      .vec_valid_i     (vec_valid_i),
      .vec_pc_i        (vec_pc_i),
      .w_retire_i      (w_retire_i),
      .w_next_pc_i     (w_next_pc_i),
      .trap_enter_i    (trap_enter),
      .mtvec_i         (mtvec_o),
      .irq_enter_i     (irq_enter),
      .ebreak_i        (dbg_ebreak_i),
      .ebreak_pc_i     (trap_req_i.pc),
      .dpc_o           (dbg_dpc_o),
      .arch_pc_wr_o    (arch_pc_wr),
      .dpc_wr_i        (dbg_dpc_wr_i),
      .gpr_req_i       (dbg_gpr_req_i),
      .gpr_rsp_o       (dbg_gpr_rsp_o),
      .gpr_rdata_i     (dbg_gpr_rdata_i),
      .fpr_req_i       (dbg_fpr_req_i),
      .fpr_rsp_o       (dbg_fpr_rsp_o),
      .fpr_rdata_i     (dbg_fpr_rdata_i),
      .w_rf_we_i       (w_rf_we_i),
      .w_rf_waddr_i    (w_rf_waddr_i),
      .w_rf_wdata_i    (w_rf_wdata_i),
      .rf_we_o         (rf_we_o),
      .rf_waddr_o      (rf_waddr_o),
      .rf_wdata_o      (rf_wdata_o),
      .w_df_we_i       (w_df_we_i),
      .w_df_waddr_i    (w_df_waddr_i),
      .w_df_flags_i    (w_df_flags_i),
      .df_we_o         (df_we_o),
      .df_waddr_o      (df_waddr_o),
      .df_flags_o      (df_flags_o),
      .w_fl_we_i       (w_fl_we_i),
      .w_fl_waddr_i    (w_fl_waddr_i),
      .w_fl_wdata_i    (w_fl_wdata_i),
      .fl_we_o         (fl_we_o),
      .fl_waddr_o      (fl_waddr_o),
      .fl_wdata_o      (fl_wdata_o),
      .e1_csr_rd_req_i (e1_csr_rd_req_i),
      .e1_csr_rd_we_i  (e1_csr_rd_we_i),
      .dbg_csr_rd_req_i(dbg_csr_rd_req_i),
      .dbg_csr_rd_we_i (dbg_csr_rd_we_i),
      .csr_rd_req_o    (csr_rd_req_o),
      .csr_rd_we_o     (csr_rd_we),
      .w_csr_wr_i      (w_csr_wr_i),
      .dbg_csr_wr_i    (dbg_csr_wr_i),
      .csr_wr_o        (csr_wr_o)
  );

endmodule
