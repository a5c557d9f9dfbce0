// od_core: the Omaha-DSP pipeline F1, F2, D, E1, E2, W with two lockstep slots, without memories.
// Function: od_core_fe (od_fetch F1/F2, od_loop_buffer, od_hwloop) and od_align feed bundles of two
// instructions to the D stage (od_core_id: decode, issue, scoreboards, GPR and FPR files);
// od_core_ex runs E1 (ALUs, branch unit, multiplier, divider, LSU and MAC requests, CSR read,
// predicates); od_core_wb completes E2, commits at W and forms the retire records; od_lsu (slot 0),
// od_mac (slot 1), od_core_fp (od_fpu in slot 1), od_branch_file, od_csr and od_trap (traps,
// interrupt sequences, shadow stack) are the shared units; od_pmp checks the F1 fetch line and the
// LSU's E2 accesses; od_core_dbg is the debug glue (halted state, debug PC, debug register and CSR
// access). TCM, BIU, core-local, interrupt-controller and debug ports are ports of od_core; the
// memories, arbiters, the controller and od_dbg sit in od_dsp_top.
// Stage control (one set for both slots): W is held by a waiting WFI; E2 by the LSU's E2 hold or a
// held W; E1 by the LSU's E1 hold, an unfinished divide, FDIV or FSQRT or a held E2; D issues only
// into an E1 that advances, not during an interrupt entry, not past a debug issue block (halt,
// step, breakpoint). Every hold is registered-state based. A trap, MRET or refetch at W flushes
// everything younger (od_trap); a mispredict in E1 flushes the younger slot and D; an interrupt
// take kills D and E1 only (and with E1 a divide, FDIV or FSQRT); the registered redirects empty
// the align unit in the next cycle and rebuild od_hwloop's fetch-side state.
// Latency: a mispredict costs three cycles, a load, multiply or extract consumer one interlock
// cycle; interrupt entry 7 cycles from the synchronized request to the handler in D, return 6.
// Handshakes: TCM, line-request and debug ports as in doc/tcm.rst, doc/fetch.rst, doc/debug.rst.
module od_core #(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type itcm_fetch_req_t = od_pkg::od_itcm_fetch_req_t,
    parameter type itcm_fetch_rsp_t = od_pkg::od_itcm_fetch_rsp_t,
    parameter type line_req_t = od_pkg::od_line_req_t,
    parameter type line_rsp_t = od_pkg::od_line_rsp_t,
    parameter type dtcm_req_t = od_tcm_pkg::od_dtcm_req_t,
    parameter type dtcm_rsp_t = od_tcm_pkg::od_dtcm_rsp_t,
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
    parameter type dbg_rf_req_t = od_dbg_pkg::od_dbg_rf_req_t,
    parameter type dbg_rf_rsp_t = od_dbg_pkg::od_dbg_rf_rsp_t,
    parameter type dbg_pc_wr_t = od_dbg_pkg::od_dbg_pc_wr_t,
    parameter type dbg_acc_t = od_dbg_pkg::od_dbg_acc_t,
    localparam int unsigned NumWp = (Cfg.num_watchpoints > 0) ? Cfg.num_watchpoints : 1,
    localparam int unsigned LbSets = Cfg.lb_lines / Cfg.lb_ways,
    localparam int unsigned LbIdxPW = ($clog2(LbSets) > 0) ? $clog2(LbSets) : 1,
    localparam int unsigned LbWayPW = ($clog2(Cfg.lb_ways) > 0) ? $clog2(Cfg.lb_ways) : 1
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test: clock gates on
    // Static configuration, sampled at reset
    input logic [31:0] boot_addr_i,  // first fetch address
    input logic [31:0] hart_id_i,  // mhartid
    // ITCM fetch port (to the ITCM arbiter)
    output itcm_fetch_req_t itcm_fetch_req_o,  // F1 line request
    input itcm_fetch_rsp_t itcm_fetch_rsp_i,  // grant and line data
    // Fetch line-request interface (to the BIU)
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
    // X DTCM (load-store unit)
    output dtcm_core_req_t xdtcm_core_req_o,  // E1 load reads, one per bank
    input logic xdtcm_core_gnt_i,  // core grant
    input dtcm_core_rsp_t xdtcm_core_rsp_i,  // read data per bank in E2
    output dtcm_req_t xdtcm_drain_req_o,  // store-buffer head
    input logic xdtcm_drain_gnt_i,  // drain accepted
    // Y DTCM (load-store unit)
    output dtcm_core_req_t ydtcm_core_req_o,  // E1 load reads, one per bank
    input logic ydtcm_core_gnt_i,  // core grant
    input dtcm_core_rsp_t ydtcm_core_rsp_i,  // read data per bank in E2
    output dtcm_req_t ydtcm_drain_req_o,  // store-buffer head
    input logic ydtcm_drain_gnt_i,  // drain accepted
    // ITCM data side (load-store unit)
    output itcm_req_t itcm_core_req_o,  // data-side load from E2
    input logic itcm_core_gnt_i,  // core grant
    input itcm_rsp_t itcm_core_rsp_i,  // line the cycle after the grant
    output itcm_req_t itcm_drain_req_o,  // store-buffer head
    input logic itcm_drain_gnt_i,  // drain accepted
    // TCM arbitration state and events
    output logic sb_full_o,  // store buffer full: drain first
    input logic tcm_force_i,  // forced AXI-slave slot this cycle
    input logic evt_bank_conflict_i,  // a TCM request lost its bank this cycle
    input logic evt_stolen_slot_i,  // a forced slave slot this cycle
    // Instruction cache (od_icache in od_dsp_top): CSR bus, FENCE.I, events
    output od_pkg::od_csr_rd_req_t ic_csr_rd_o,  // E1 CSR read request (core or debug)
    input od_pkg::od_csr_rd_rsp_t ic_csr_rd_i,  // the cache's answer (hit, data)
    output od_pkg::od_csr_wr_t ic_csr_wr_o,  // W write broadcast
    output logic ic_fencei_o,  // a FENCE.I commits
    input od_icache_pkg::od_ic_evt_t ic_evt_i,  // events of this cycle (mhpmcounter10..13)
    // BIU data side (load-store unit, AXI space)
    output biu_ld_req_t biu_ld_req_o,  // AXI load from E2
    input logic biu_ld_gnt_i,  // load taken
    input biu_ld_rsp_t biu_ld_rsp_i,  // load beat or bus error
    input logic biu_ld_overlap_i,  // a write in flight overlaps the load
    output biu_st_req_t biu_st_req_o,  // store-buffer head for AXI space
    input logic biu_st_gnt_i,  // store taken (posted)
    input logic biu_wr_idle_i,  // no AXI write in flight
    // Core-local register port (load-store unit, to the interrupt controller)
    output reg_req_t periph_req_o,  // registered load or store request
    input reg_rsp_t periph_rsp_i,  // response the cycle after the request
    // Interrupt controller: candidate and request
    input logic irq_req_i,  // the candidate is above level/thresh
    input logic irq_cand_valid_i,  // a candidate is presented (registered)
    input od_irq_pkg::irq_id_t irq_cand_id_i,  // candidate ID (registered)
    input od_irq_pkg::irq_prio_t irq_cand_prio_i,  // candidate priority (registered)
    // Interrupt controller: pending classes (mip)
    input logic irq_msip_i,  // mip.MSIP (registered)
    input logic irq_mtip_i,  // mip.MTIP (registered)
    input logic irq_meip_i,  // mip.MEIP (registered)
    // Interrupt controller: claim, complete, level, threshold and class enables (registers)
    output logic irq_claim_o,  // claim of irq_claim_id_o
    output od_irq_pkg::irq_id_t irq_claim_id_o,  // ID whose handler is entered
    output logic irq_complete_o,  // complete of irq_complete_id_o
    output od_irq_pkg::irq_id_t irq_complete_id_o,  // ID whose handler returns
    output od_irq_pkg::irq_prio_t irq_level_o,  // odlevel
    output od_irq_pkg::irq_prio_t irq_thresh_o,  // odthresh
    output logic irq_msie_o,  // mie.MSIE
    output logic irq_mtie_o,  // mie.MTIE
    output logic irq_meie_o,  // mie.MEIE
    // Debug run control, breakpoints, watchpoints and EBREAK halt (od_dbg, doc/debug.rst)
    input logic dbg_halt_req_i,  // stop issue, drain, halt (register-based)
    input logic dbg_irq_mask_i,  // take no interrupt
    input logic dbg_ebreak_halt_i,  // CTRL.EBREAK_HALT
    output logic dbg_halted_o,  // halted (register)
    output logic dbg_issue_o,  // D issues at least one instruction this cycle
    output logic dbg_pipe_empty_o,  // E1, E2 and W are empty (registers)
    output logic [1:0] dbg_d_valid_o,  // D bundle position valid ([0] older)
    output od_pkg::word_t [1:0] dbg_d_pc_o,  // its PC (align registers)
    input logic [1:0] dbg_issue_block_i,  // the position may not issue (late)
    output dbg_acc_t dbg_e2_acc_o,  // slot-0 access performed in E2
    input logic [NumWp-1:0] dbg_wp_hit_i,  // watchpoints matching it (late)
    output logic [NumWp-1:0] dbg_wp_commit_o,  // the W instruction with these hits commits
    output logic dbg_ebreak_o,  // an EBREAK in W halts (it does not commit)
    // Debug register access of a halted core
    input dbg_rf_req_t dbg_gpr_req_i,  // GPR read or write
    output dbg_rf_rsp_t dbg_gpr_rsp_o,  // its value
    input dbg_rf_req_t dbg_fpr_req_i,  // FPR read or write
    output dbg_rf_rsp_t dbg_fpr_rsp_o,  // its value
    input od_pkg::od_csr_rd_req_t dbg_csr_rd_req_i,  // CSR read and legality check
    input logic dbg_csr_rd_we_i,  // the access writes
    output od_pkg::word_t dbg_csr_rdata_o,  // CSR value
    output logic dbg_csr_illegal_o,  // illegal with machine privilege
    input od_pkg::od_csr_wr_t dbg_csr_wr_i,  // CSR write broadcast
    output od_pkg::word_t dbg_dpc_o,  // PC of the next instruction
    input dbg_pc_wr_t dbg_dpc_wr_i,  // new next PC
    // Debug access to the loop buffer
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
    // Status
    output logic sleep_o,  // waiting in WFI (registered)
    // Retire interface
    output retire_t retire_o,  // instructions leaving W, rec[0] older
    // Trace encoder (doc/trace.rst): state in the cycle the instructions are in W (registers)
    output logic [1:0] trc_priv_o,  // privilege (11 machine, 00 user)
    output od_pkg::word_t [od_pkg::NUM_HWLOOP-1:0] trc_lp_start_o,  // committed loop start
    output od_pkg::word_t [od_pkg::NUM_HWLOOP-1:0] trc_lp_end_o,  // committed loop end
    output od_pkg::word_t [od_pkg::NUM_HWLOOP-1:0] trc_lp_count_o  // committed loop count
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
  // stall_w reaches od_core_wb's leave, the retire record's next PC and od_hwloop's per-slot
  // commit, whose redirect reaches the trap request through other bits of the same vectors and
  // structs: no loop bit by bit (the Yosys elaboration checks it); Verilator sees them whole.
  /* verilator lint_off UNOPTFLAT */
  logic                                        stall_w;
  /* verilator lint_on UNOPTFLAT */
  logic                                        stall_e2;
  logic                                        stall_e1;
  logic                                        flush;
  logic                                        mispredict;
  logic                                        pipe_empty;
  logic                                        serial_busy;
  // loop setup leaving E1 and in E2 (the fetch-side loop copy of od_hwloop)
  logic                                        e1_lp_wr;
  logic                                        e1_lp_lid;
  word_t                                       e1_lp_start;
  word_t                                       e1_lp_last;
  word_t                                       e1_lp_count;
  logic                                        lp_kill;
  // front end
  od_redirect_t                                redirect_trap;
  od_redirect_t                                redirect_br;
  od_bp_update_t                               bp_update_br;
  od_bp_update_t                               bp_update_w;
  od_bundle_t                                  bundle;
  logic                                        itcm_read;
  // D/E1
  logic                         [NUM_SLOT-1:0] d_valid;
  logic                                        d_swap;
  od_e1_rec_t                   [NUM_SLOT-1:0] d_pos;
  logic                                        ev_dual;
  logic                                        ev_stall;
  // E1
  logic                         [NUM_SLOT-1:0] e1_valid;
  logic                                        e1_serial;
  logic                         [NUM_SLOT-1:0] e1_wr_ok;
  logic                         [NUM_SLOT-1:0] e1_kill;
  logic                                        div_wait;
  // E2 and W
  logic                         [NUM_SLOT-1:0] e2_valid;
  od_e2_rec_t                   [NUM_SLOT-1:0] e2_rec;
  logic                         [NUM_SLOT-1:0] w_valid;
  od_w_rec_t                    [NUM_SLOT-1:0] w_rec;
  logic                                        w_serial;
  logic                         [         2:0] w_rf_we;
  reg_idx_t                     [         2:0] w_rf_waddr;
  word_t                        [         2:0] w_rf_wdata;
  logic                         [         2:0] rf_we;
  reg_idx_t                     [         2:0] rf_waddr;
  word_t                        [         2:0] rf_wdata;
  // branch file
  logic                         [         2:0] w_df_we;
  reg_idx_t                     [         2:0] w_df_waddr;
  od_dflags_t                   [         2:0] w_df_flags;
  logic                         [         2:0] df_we;
  reg_idx_t                     [         2:0] df_waddr;
  od_dflags_t                   [         2:0] df_flags;
  // CSR bus
  od_csr_rd_req_t                              csr_rd_req;
  od_csr_rd_req_t                              e1_csr_rd_req;
  logic                                        e1_csr_rd_we;
  od_csr_wr_t                                  w_csr_wr;
  word_t                                       csr_rdata;
  logic                                        csr_illegal;
  od_csr_rd_rsp_t                              csr_bf_rsp;
  od_csr_rd_rsp_t                              csr_lsu_rsp;
  od_csr_rd_rsp_t                              csr_mac_rsp;
  od_csr_rd_rsp_t                              csr_loop_rsp;
  od_csr_rd_rsp_t                              csr_fpu_rsp;
  od_csr_wr_t                                  csr_wr;
  logic                         [         1:0] priv;
  word_t                                       mtvec;
  logic                                        static_pred;
  logic                         [         1:0] instret_inc;
  // trap unit
  od_trap_req_t                                trap_req;
  logic                                        refetch;
  word_t                                       refetch_pc;
  logic                                        wfi_stall;
  // interrupt sequences (od_trap)
  logic                                        irq_kill;
  logic                                        issue_hold;
  logic                                        intr_mark;
  logic                                        intr_ovf;
  od_irq_pkg::irq_id_t                         intr_id;
  od_irq_pkg::irq_prio_t                       intr_prio;
  logic                                        mret_chain;
  logic                                        mret_ufl;
  word_t                                       mret_next_pc;
  logic                                        w_retire;
  word_t                                       w_next_pc;
  logic                                        vec_done;
  logic                                        vec_valid;
  word_t                                       vec_pc;
  // DSP context of the shadow stack
  od_ss_ctx_t                                  ctx;
  od_ss_ctx_t                                  ctx_rst;
  logic                                        ctx_restore;
  logic                                        ctx_clear;
  // load-store unit
  logic                                        lsu_e1_hold;
  logic                                        lsu_e2_hold;
  // PMP checks (od_pmp)
  line_addr_t                                  pmp_fetch_line;
  logic                         [         1:0] pmp_fetch_priv;
  logic                         [         1:0] pmp_fetch_allow;
  od_pmp_pkg::od_pmp_data_req_t                pmp_x_req;
  od_pmp_pkg::od_pmp_data_req_t                pmp_y_req;
  od_pmp_pkg::od_pmp_data_req_t                pmp_xu_req;
  od_pmp_pkg::od_pmp_data_req_t                pmp_yu_req;
  logic                                        pmp_x_allow;
  logic                                        pmp_y_allow;
  logic                                        pmp_xu_allow;
  logic                                        pmp_yu_allow;
  // MAC unit
  // z and s of the MAC GPR result are derived from the W value like every GPR result's flags;
  // only v comes from the unit
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDSIGNAL */
  // FP side
  logic                                        fs_off;
  logic                                        fs_dirty;
  logic                         [         2:0] frm;
  od_fp_e1_t                    [NUM_SLOT-1:0] d_fp;
  logic                                        fpu_hold;
  logic                                        fpr_we;
  reg_idx_t                                    fpr_waddr;
  word_t                                       fpr_wdata;
  logic                                        fl_we;
  reg_idx_t                                    fl_waddr;
  word_t                                       fl_wdata;
  logic                                        w_fl_we;
  reg_idx_t                                    w_fl_waddr;
  word_t                                       w_fl_wdata;
  // debug
  logic                                        dbg_halted;
  word_t                                       dbg_gpr_rdata;
  word_t                                       dbg_fpr_rdata;
  logic                                        dbg_ebreak;
  od_dbg_pkg::od_dbg_acc_t                     e2_acc;

  // -----------------------------------------------------------------------------------------------
  // Stage control
  // -----------------------------------------------------------------------------------------------
  assign stall_w = wfi_stall;
  assign stall_e2 = stall_w || lsu_e2_hold;
  assign stall_e1 = stall_e2 || lsu_e1_hold || div_wait || fpu_hold;
  assign pipe_empty = (e1_valid == '0) && (e2_valid == '0) && (w_valid == '0);
  assign serial_busy = e1_serial || w_serial ||
                       (e2_valid[0] && e2_rec[0].serial) || (e2_valid[1] && e2_rec[1].serial);

  // -----------------------------------------------------------------------------------------------
  // Front end: F1, F2, loop buffer and hardware loops (od_core_fe), align unit
  // -----------------------------------------------------------------------------------------------
  logic                                        lb_hit_evt;
  word_t        [NUM_SLOT-1:0]                 hw_e2_end_pc;
  logic                                        hw_w_load;
  // The younger's commit depends on od_hwloop's kill, which depends on the older's commit only:
  // no loop bit by bit (the Yosys elaboration checks it); Verilator sees the vector whole.
  /* verilator lint_off UNOPTFLAT */
  logic         [NUM_SLOT-1:0]                 hw_commit;
  /* verilator lint_on UNOPTFLAT */
  logic         [NUM_SLOT-1:0]                 hw_taken;
  logic         [NUM_SLOT-1:0][NUM_HWLOOP-1:0] hw_mark;
  logic                                        hw_lp_valid;
  logic                                        hw_lp_lid;
  word_t                                       hw_lp_end;
  word_t                                       hw_lp_count;
  logic                                        hw_lbctl_valid;
  logic         [         1:0]                 hw_lbctl_op;
  word_t        [NUM_SLOT-1:0]                 hw_next_pc;
  logic                                        hw_kill_young;
  od_redirect_t                                hw_redirect;



  od_core_front #(
      .Cfg             (Cfg),
      .itcm_fetch_req_t(itcm_fetch_req_t),
      .itcm_fetch_rsp_t(itcm_fetch_rsp_t),
      .line_req_t      (line_req_t),
      .line_rsp_t      (line_rsp_t),
      .dbg_rf_req_t    (dbg_rf_req_t)
  ) u_front (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_mode_i      (test_mode_i),
      .boot_addr_i      (boot_addr_i),
      .redirect_trap_i  (redirect_trap),
      .redirect_br_i    (redirect_br),
      .bp_update_w_i    (bp_update_w),
      .bp_update_br_i   (bp_update_br),
      .static_pred_i    (static_pred),
      .itcm_fetch_req_o (itcm_fetch_req_o),
      .itcm_fetch_rsp_i (itcm_fetch_rsp_i),
      .line_req_o       (line_req_o),
      .line_req_ready_i (line_req_ready_i),
      .line_rsp_i       (line_rsp_i),
      .ic_en_i          (ic_en_i),
      .ic_nc_i          (ic_nc_i),
      .ic_req_o         (ic_req_o),
      .ic_req_ready_i   (ic_req_ready_i),
      .ic_rsp_i         (ic_rsp_i),
      .ic_kill_o        (ic_kill_o),
      .vec_done_o       (vec_done),
      .vec_valid_o      (vec_valid),
      .vec_pc_o         (vec_pc),
      .priv_i           (priv),
      .pmp_fetch_line_o (pmp_fetch_line),
      .pmp_fetch_priv_o (pmp_fetch_priv),
      .pmp_fetch_allow_i(pmp_fetch_allow),
      .hw_e2_end_pc_i   (hw_e2_end_pc),
      .hw_w_load_i      (hw_w_load),
      .hw_commit_i      (hw_commit),
      .hw_taken_i       (hw_taken),
      .hw_mark_i        (hw_mark),
      .e1_lp_wr_i       (e1_lp_wr),
      .e1_lp_lid_i      (e1_lp_lid),
      .e1_lp_start_i    (e1_lp_start),
      .e1_lp_last_i     (e1_lp_last),
      .e1_lp_count_i    (e1_lp_count),
      .flush_i          (flush),
      .hw_lp_valid_i    (hw_lp_valid),
      .hw_lp_lid_i      (hw_lp_lid),
      .hw_lp_end_i      (hw_lp_end),
      .hw_lp_count_i    (hw_lp_count),
      .hw_lbctl_valid_i (hw_lbctl_valid),
      .hw_lbctl_op_i    (hw_lbctl_op),
      .hw_next_pc_o     (hw_next_pc),
      .hw_kill_young_o  (hw_kill_young),
      .hw_redirect_o    (hw_redirect),
      .csr_rd_req_i     (csr_rd_req),
      .csr_loop_rsp_o   (csr_loop_rsp),
      .csr_wr_i         (csr_wr),
      .ctx_lp_start_o   (ctx.lp_start),
      .ctx_lp_end_o     (ctx.lp_end),
      .ctx_lp_count_o   (ctx.lp_count),
      .ctx_lb_lock_o    (ctx.lb_lock),
      .ctx_restore_i    (ctx_restore),
      .ctx_rst_i        (ctx_rst),
      .ctx_clear_i      (ctx_clear),
      .dbg_lb_inval_i   (dbg_lb_inval_i),
      .dbg_lb_req_i     (dbg_lb_req_i),
      .dbg_lb_set_i     (dbg_lb_set_i),
      .dbg_lb_way_i     (dbg_lb_way_i),
      .dbg_lb_valid_o   (dbg_lb_valid_o),
      .dbg_lb_line_o    (dbg_lb_line_o),
      .dbg_lb_v_o       (dbg_lb_v_o),
      .dbg_lb_e_o       (dbg_lb_e_o),
      .dbg_lb_l_o       (dbg_lb_l_o),
      .dbg_lb_data_o    (dbg_lb_data_o),
      .itcm_read_o      (itcm_read),
      .lb_hit_evt_o     (lb_hit_evt),
      .fencei_commit_o  (ic_fencei_o),
      .bundle_o         (bundle),
      .e2_valid_i       (e2_valid),
      .e2_rec_i         (e2_rec),
      .w_valid_i        (w_valid),
      .w_rec_i          (w_rec),
      .stall_w_i        (stall_w),
      .fs_off_i         (fs_off),
      .frm_i            (frm),
      .stall_e1_i       (stall_e1),
      .stall_e2_i       (stall_e2),
      .mispredict_i     (mispredict),
      .lp_kill_i        (lp_kill),
      .irq_kill_i       (irq_kill),
      .issue_hold_i     (issue_hold),
      .dbg_issue_block_i(dbg_issue_block_i),
      .pipe_empty_i     (pipe_empty),
      .serial_busy_i    (serial_busy),
      .e1_wr_ok_i       (e1_wr_ok),
      .e1_kill_i        (e1_kill),
      .rf_we_i          (rf_we),
      .rf_waddr_i       (rf_waddr),
      .rf_wdata_i       (rf_wdata),
      .fl_we_i          (fl_we),
      .fl_waddr_i       (fl_waddr),
      .fl_wdata_i       (fl_wdata),
      .fpr_we_i         (fpr_we),
      .fpr_waddr_i      (fpr_waddr),
      .fpr_wdata_i      (fpr_wdata),
      .dbg_halted_i     (dbg_halted),
      .dbg_gpr_req_i    (dbg_gpr_req_i),
      .dbg_gpr_rdata_o  (dbg_gpr_rdata),
      .dbg_fpr_req_i    (dbg_fpr_req_i),
      .dbg_fpr_rdata_o  (dbg_fpr_rdata),
      .d_valid_o        (d_valid),
      .d_swap_o         (d_swap),
      .d_pos_o          (d_pos),
      .d_fp_o           (d_fp),
      .ev_dual_o        (ev_dual),
      .ev_stall_o       (ev_stall)
  );

  od_core_exec #(
      .Cfg            (Cfg),
      .dtcm_req_t     (dtcm_req_t),
      .dtcm_core_req_t(dtcm_core_req_t),
      .dtcm_core_rsp_t(dtcm_core_rsp_t),
      .itcm_req_t     (itcm_req_t),
      .itcm_rsp_t     (itcm_rsp_t),
      .retire_t       (retire_t),
      .biu_ld_req_t   (biu_ld_req_t),
      .biu_ld_rsp_t   (biu_ld_rsp_t),
      .biu_st_req_t   (biu_st_req_t),
      .reg_req_t      (reg_req_t),
      .reg_rsp_t      (reg_rsp_t)
  ) u_exec (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_mode_i      (test_mode_i),
      .d_valid_i        (d_valid),
      .d_swap_i         (d_swap),
      .d_pos_i          (d_pos),
      .stall_e1_i       (stall_e1),
      .stall_e2_i       (stall_e2),
      .flush_i          (flush),
      .irq_kill_i       (irq_kill),
      .e1_csr_rd_req_o  (e1_csr_rd_req),
      .e1_csr_rd_we_o   (e1_csr_rd_we),
      .csr_rdata_i      (csr_rdata),
      .csr_illegal_i    (csr_illegal),
      .div_wait_o       (div_wait),
      .e1_valid_o       (e1_valid),
      .e1_serial_o      (e1_serial),
      .e1_wr_ok_o       (e1_wr_ok),
      .e1_kill_o        (e1_kill),
      .mispredict_o     (mispredict),
      .e1_lp_wr_o       (e1_lp_wr),
      .e1_lp_lid_o      (e1_lp_lid),
      .e1_lp_start_o    (e1_lp_start),
      .e1_lp_last_o     (e1_lp_last),
      .e1_lp_count_o    (e1_lp_count),
      .lp_kill_o        (lp_kill),
      .redirect_br_o    (redirect_br),
      .bp_update_br_o   (bp_update_br),
      .e2_valid_o       (e2_valid),
      .e2_rec_o         (e2_rec),
      .w_valid_o        (w_valid),
      .w_rec_o          (w_rec),
      .stall_w_i        (stall_w),
      .w_serial_o       (w_serial),
      .w_rf_we_o        (w_rf_we),
      .w_rf_waddr_o     (w_rf_waddr),
      .w_rf_wdata_o     (w_rf_wdata),
      .w_df_we_o        (w_df_we),
      .w_df_waddr_o     (w_df_waddr),
      .w_df_flags_o     (w_df_flags),
      .w_fl_we_o        (w_fl_we),
      .w_fl_waddr_o     (w_fl_waddr),
      .w_fl_wdata_o     (w_fl_wdata),
      .fs_dirty_o       (fs_dirty),
      .ctx_lb_lock_i    (ctx.lb_lock),
      .w_csr_wr_o       (w_csr_wr),
      .trap_req_o       (trap_req),
      .refetch_o        (refetch),
      .refetch_pc_o     (refetch_pc),
      .mtvec_i          (mtvec),
      .hw_e2_end_pc_o   (hw_e2_end_pc),
      .hw_w_load_o      (hw_w_load),
      .hw_commit_o      (hw_commit),
      .hw_taken_o       (hw_taken),
      .hw_mark_o        (hw_mark),
      .hw_lp_valid_o    (hw_lp_valid),
      .hw_lp_lid_o      (hw_lp_lid),
      .hw_lp_end_o      (hw_lp_end),
      .hw_lp_count_o    (hw_lp_count),
      .hw_lbctl_valid_o (hw_lbctl_valid),
      .hw_lbctl_op_o    (hw_lbctl_op),
      .hw_next_pc_i     (hw_next_pc),
      .hw_kill_young_i  (hw_kill_young),
      .hw_redirect_i    (hw_redirect),
      .bp_update_w_o    (bp_update_w),
      .intr_mark_i      (intr_mark),
      .intr_ovf_i       (intr_ovf),
      .intr_id_i        (intr_id),
      .intr_prio_i      (intr_prio),
      .mret_chain_i     (mret_chain),
      .mret_ufl_i       (mret_ufl),
      .mret_next_pc_i   (mret_next_pc),
      .vec_valid_i      (vec_valid),
      .vec_pc_i         (vec_pc),
      .w_retire_o       (w_retire),
      .w_next_pc_o      (w_next_pc),
      .instret_inc_o    (instret_inc),
      .retire_o         (retire_o),
      .e2_acc_o         (e2_acc),
      .dbg_wp_hit_i     (dbg_wp_hit_i),
      .dbg_wp_commit_o  (dbg_wp_commit_o),
      .dbg_ebreak_halt_i(dbg_ebreak_halt_i),
      .dbg_ebreak_o     (dbg_ebreak),
      .fpr_we_o         (fpr_we),
      .fpr_wdata_o      (fpr_wdata),
      .d_fp_i           (d_fp),
      .fpu_hold_o       (fpu_hold),
      .fpr_waddr_o      (fpr_waddr),
      .frm_o            (frm),
      .csr_fpu_rsp_o    (csr_fpu_rsp),
      .df_we_i          (df_we),
      .df_waddr_i       (df_waddr),
      .df_flags_i       (df_flags),
      .csr_rd_req_i     (csr_rd_req),
      .csr_bf_rsp_o     (csr_bf_rsp),
      .csr_wr_i         (csr_wr),
      .ctx_sflags_o     (ctx.sflags),
      .ctx_gpr_z_o      (ctx.gpr_z),
      .ctx_gpr_s_o      (ctx.gpr_s),
      .ctx_gpr_v_o      (ctx.gpr_v),
      .ctx_restore_i    (ctx_restore),
      .ctx_rst_i        (ctx_rst),
      .lsu_e1_hold_o    (lsu_e1_hold),
      .lsu_e2_hold_o    (lsu_e2_hold),
      .csr_lsu_rsp_o    (csr_lsu_rsp),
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
      .pmp_x_req_o      (pmp_x_req),
      .pmp_y_req_o      (pmp_y_req),
      .pmp_xu_req_o     (pmp_xu_req),
      .pmp_yu_req_o     (pmp_yu_req),
      .pmp_x_allow_i    (pmp_x_allow),
      .pmp_y_allow_i    (pmp_y_allow),
      .pmp_xu_allow_i   (pmp_xu_allow),
      .pmp_yu_allow_i   (pmp_yu_allow),
      .csr_mac_rsp_o    (csr_mac_rsp),
      .ctx_acc_o        (ctx.acc),
      .ctx_acc_v_o      (ctx.acc_v)
  );

  assign dbg_e2_acc_o = dbg_acc_t'(e2_acc);
  assign dbg_ebreak_o = dbg_ebreak;


  od_core_cs #(
      .Cfg         (Cfg),
      .dbg_rf_req_t(dbg_rf_req_t),
      .dbg_rf_rsp_t(dbg_rf_rsp_t),
      .dbg_pc_wr_t (dbg_pc_wr_t)
  ) u_cs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .pmp_fetch_line_i   (pmp_fetch_line),
      .itcm_read_i        (itcm_read),
      .lb_hit_evt_i       (lb_hit_evt),
      .ev_dual_i          (ev_dual),
      .mispredict_i       (mispredict),
      .lp_kill_i          (lp_kill),
      .evt_bank_conflict_i(evt_bank_conflict_i),
      .evt_stolen_slot_i  (evt_stolen_slot_i),
      .ic_evt_i           (ic_evt_i),
      .ev_stall_i         (ev_stall),
      .w_serial_i         (w_serial),
      .e2_valid_i         (e2_valid),
      .e2_rec_i           (e2_rec),
      .csr_rd_req_o       (csr_rd_req),
      .csr_wr_o           (csr_wr),
      .boot_addr_i        (boot_addr_i),
      .dbg_halted_o       (dbg_halted),
      .pipe_empty_i       (pipe_empty),
      .vec_valid_i        (vec_valid),
      .vec_pc_i           (vec_pc),
      .dbg_ebreak_i       (dbg_ebreak),
      .dbg_dpc_wr_i       (dbg_dpc_wr_i),
      .dbg_gpr_req_i      (dbg_gpr_req_i),
      .dbg_gpr_rsp_o      (dbg_gpr_rsp_o),
      .dbg_gpr_rdata_i    (dbg_gpr_rdata),
      .dbg_fpr_req_i      (dbg_fpr_req_i),
      .dbg_fpr_rsp_o      (dbg_fpr_rsp_o),
      .dbg_fpr_rdata_i    (dbg_fpr_rdata),
      .w_rf_we_i          (w_rf_we),
      .w_rf_waddr_i       (w_rf_waddr),
      .w_rf_wdata_i       (w_rf_wdata),
      .rf_we_o            (rf_we),
      .rf_waddr_o         (rf_waddr),
      .rf_wdata_o         (rf_wdata),
      .w_df_we_i          (w_df_we),
      .w_df_waddr_i       (w_df_waddr),
      .w_df_flags_i       (w_df_flags),
      .df_we_o            (df_we),
      .df_waddr_o         (df_waddr),
      .df_flags_o         (df_flags),
      .w_fl_we_i          (w_fl_we),
      .w_fl_waddr_i       (w_fl_waddr),
      .w_fl_wdata_i       (w_fl_wdata),
      .fl_we_o            (fl_we),
      .fl_waddr_o         (fl_waddr),
      .fl_wdata_o         (fl_wdata),
      .e1_csr_rd_req_i    (e1_csr_rd_req),
      .e1_csr_rd_we_i     (e1_csr_rd_we),
      .dbg_csr_rd_req_i   (dbg_csr_rd_req_i),
      .dbg_csr_rd_we_i    (dbg_csr_rd_we_i),
      .w_csr_wr_i         (w_csr_wr),
      .dbg_csr_wr_i       (dbg_csr_wr_i),
      .priv_o             (priv),
      .hart_id_i          (hart_id_i),
      .csr_rdata_o        (csr_rdata),
      .csr_illegal_o      (csr_illegal),
      .dbg_csr_illegal_o  (dbg_csr_illegal_o),
      .instret_inc_i      (instret_inc),
      .fs_dirty_i         (fs_dirty),
      .fs_off_o           (fs_off),
      .irq_msip_i         (irq_msip_i),
      .irq_mtip_i         (irq_mtip_i),
      .irq_meip_i         (irq_meip_i),
      .irq_msie_o         (irq_msie_o),
      .irq_mtie_o         (irq_mtie_o),
      .irq_meie_o         (irq_meie_o),
      .mtvec_o            (mtvec),
      .static_pred_o      (static_pred),
      .csr_bf_rsp_i       (csr_bf_rsp),
      .csr_lsu_rsp_i      (csr_lsu_rsp),
      .csr_mac_rsp_i      (csr_mac_rsp),
      .csr_loop_rsp_i     (csr_loop_rsp),
      .csr_fpu_rsp_i      (csr_fpu_rsp),
      .csr_ic_rsp_i       (ic_csr_rd_i),
      .pmp_fetch_priv_i   (pmp_fetch_priv),
      .pmp_fetch_allow_o  (pmp_fetch_allow),
      .pmp_yu_req_i       (pmp_yu_req),
      .pmp_xu_req_i       (pmp_xu_req),
      .pmp_y_req_i        (pmp_y_req),
      .pmp_x_req_i        (pmp_x_req),
      .pmp_yu_allow_o     (pmp_yu_allow),
      .pmp_xu_allow_o     (pmp_xu_allow),
      .pmp_y_allow_o      (pmp_y_allow),
      .pmp_x_allow_o      (pmp_x_allow),
      .flush_o            (flush),
      .irq_kill_o         (irq_kill),
      .trap_req_i         (trap_req),
      .refetch_i          (refetch),
      .refetch_pc_i       (refetch_pc),
      .w_valid_i          (w_valid),
      .stall_e2_i         (stall_e2),
      .stall_w_i          (stall_w),
      .w_retire_i         (w_retire),
      .w_next_pc_i        (w_next_pc),
      .dbg_dpc_o          (dbg_dpc_o),
      .vec_done_i         (vec_done),
      .dbg_halt_req_i     (dbg_halt_req_i),
      .irq_req_i          (irq_req_i),
      .dbg_irq_mask_i     (dbg_irq_mask_i),
      .irq_cand_valid_i   (irq_cand_valid_i),
      .irq_cand_id_i      (irq_cand_id_i),
      .irq_cand_prio_i    (irq_cand_prio_i),
      .irq_claim_o        (irq_claim_o),
      .irq_claim_id_o     (irq_claim_id_o),
      .irq_complete_o     (irq_complete_o),
      .irq_complete_id_o  (irq_complete_id_o),
      .irq_level_o        (irq_level_o),
      .irq_thresh_o       (irq_thresh_o),
      .redirect_trap_o    (redirect_trap),
      .wfi_stall_o        (wfi_stall),
      .sleep_o            (sleep_o),
      .issue_hold_o       (issue_hold),
      .intr_mark_o        (intr_mark),
      .intr_ovf_o         (intr_ovf),
      .intr_id_o          (intr_id),
      .intr_prio_o        (intr_prio),
      .mret_chain_o       (mret_chain),
      .mret_ufl_o         (mret_ufl),
      .mret_next_pc_o     (mret_next_pc),
      .ctx_i              (ctx),
      .ctx_restore_o      (ctx_restore),
      .ctx_rst_o          (ctx_rst),
      .ctx_clear_o        (ctx_clear)
  );

  // The instruction cache takes the CSR bus like the units inside the core
  assign ic_csr_rd_o      = csr_rd_req;
  assign ic_csr_wr_o      = csr_wr;






  assign dbg_halted_o     = dbg_halted;
  assign trc_priv_o       = priv;
  assign trc_lp_start_o   = ctx.lp_start;
  assign trc_lp_end_o     = ctx.lp_end;
  assign trc_lp_count_o   = ctx.lp_count;
  assign dbg_issue_o      = d_valid != '0;
  assign dbg_pipe_empty_o = pipe_empty;
  assign dbg_csr_rdata_o  = csr_rdata;

  always_comb begin : p_dbg_d
    for (int unsigned p = 0; p < 2; p++) begin
      dbg_d_valid_o[p] = bundle[p].valid;
      dbg_d_pc_o[p]    = bundle[p].pc;
    end
  end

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
  a_redirects_exclusive_d :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (redirect_trap.valid || redirect_br.valid) |-> !bundle[0].valid)
  else $error("od_core: bundle presented while a redirect is in F1");
  a_vector_queue_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_valid |-> !bundle[0].valid)
  else $error("od_core: bundle presented beside the handler redirect of a vector read");
  a_serial_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (((d_valid[0] || d_valid[1]) && (d_pos[0].dec.serial || d_pos[0].dec.exc)) ||
     (d_valid[1] && d_valid[0] && (d_pos[1].dec.serial || d_pos[1].dec.exc))) |->
    pipe_empty)
  else $error("od_core: serializing instruction issued into a busy pipeline");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
