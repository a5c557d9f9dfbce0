// od_dbg: the debug unit, with its two clock domains (doc/debug.rst). od_dbg_apb (APB slave,
// debug clock) and od_dbg_core (core-side debug control, core clock) are connected only
// through common cells: od_cdc_handshake for the request and for the response word, and
// od_sync for the core status bits that the APB side shows in STATUS.
// Function: structural only. Every APB access that touches core-domain state crosses as one
// request word and returns as one response word while the APB transfer waits with PREADY low.
// Resets: dbg_rst_ni resets the debug domain; the core-side ends of both crossings use
// dbg_core_rst_ni, the same debug reset released in the core clock, so both ends of each
// crossing are reset together (od_dbg_core passes it to its configuration, run control and
// access port through a synchronizer). rst_ni (core-domain reset) resets only the run control
// and the access port of od_dbg_core.
// Latency: a core access takes two crossings (SyncStages destination cycles each plus one
// cycle of the other side) plus its execution; 60 to 90 ns at 100/400 MHz.
// Handshakes: APB4 on the debug side; the core-side ports are those of od_dbg_core.
module od_dbg
  import od_dbg_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type apb_req_t = od_apb_pkg::apb_req_t,
    parameter type apb_rsp_t = od_apb_pkg::apb_rsp_t,
    parameter type rf_req_t = od_dbg_pkg::od_dbg_rf_req_t,
    parameter type rf_rsp_t = od_dbg_pkg::od_dbg_rf_rsp_t,
    parameter type pc_wr_t = od_dbg_pkg::od_dbg_pc_wr_t,
    parameter type acc_t = od_dbg_pkg::od_dbg_acc_t,
    parameter type csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter type csr_wr_t = od_pkg::od_csr_wr_t,
    parameter type itcm_req_t = od_tcm_pkg::od_itcm_req_t,
    parameter type itcm_rsp_t = od_tcm_pkg::od_itcm_rsp_t,
    parameter type dtcm_req_t = od_tcm_pkg::od_dtcm_req_t,
    parameter type dtcm_rsp_t = od_tcm_pkg::od_dtcm_rsp_t,
    parameter type biu_req_t = od_dbg_pkg::od_dbg_biu_req_t,
    parameter type biu_rsp_t = od_dbg_pkg::od_dbg_biu_rsp_t,
    parameter int unsigned SyncStages = 2,  // synchronizer flops of every crossing
    localparam int unsigned NumWp = (Cfg.num_watchpoints > 0) ? Cfg.num_watchpoints : 1,
    localparam int unsigned LbSets = Cfg.lb_lines / Cfg.lb_ways,
    localparam int unsigned LbIdxPW = ($clog2(LbSets) > 0) ? $clog2(LbSets) : 1,
    localparam int unsigned LbWayPW = ($clog2(Cfg.lb_ways) > 0) ? $clog2(Cfg.lb_ways) : 1
) (
    // Debug clock domain
    input logic dbg_clk_i,  // debug clock (100 MHz)
    input logic dbg_rst_ni,  // debug reset, in dbg_clk_i
    input apb_req_t apb_req_i,  // APB request
    output apb_rsp_t apb_rsp_o,  // APB response
    // Core clock domain: clock and resets
    input logic clk_i,  // core clock (400 MHz)
    input logic rst_ni,  // core-domain reset
    input logic dbg_core_rst_ni,  // debug reset, in clk_i
    input logic test_mode_i,  // scan test: reset cells follow their inputs
    // Run control (od_core)
    output logic halt_req_o,  // stop issue, drain, halt
    output logic step_o,  // a step is in progress
    output logic irq_mask_o,  // take no interrupt
    input logic halted_i,  // the core is halted
    input logic issue_i,  // D issued an instruction
    input logic pipe_empty_i,  // E1, E2 and W are empty
    // Breakpoints: D bundle ([0] older)
    input logic [1:0] d_valid_i,  // bundle position valid
    input od_pkg::word_t [1:0] d_pc_i,  // its PC
    output logic [1:0] issue_block_o,  // the position may not issue
    // Watchpoints
    input acc_t e2_acc_i,  // access performed in E2
    output logic [NumWp-1:0] wp_hit_o,  // watchpoint n matches it
    input logic [NumWp-1:0] wp_commit_i,  // a hit instruction commits
    // EBREAK halt (CTRL.EBREAK_HALT)
    output logic ebreak_halt_o,  // an EBREAK halts the core
    input logic ebreak_i,  // an EBREAK in W halts
    // Register access of a halted core
    output rf_req_t gpr_req_o,  // GPR read or write
    input rf_rsp_t gpr_rsp_i,  // GPR value
    output rf_req_t fpr_req_o,  // FPR read or write
    input rf_rsp_t fpr_rsp_i,  // FPR value or missing FPU
    output csr_rd_req_t csr_rd_req_o,  // CSR read and legality check
    output logic csr_rd_we_o,  // the access writes
    input od_pkg::word_t csr_rdata_i,  // CSR value
    input logic csr_illegal_i,  // the access is illegal
    output csr_wr_t csr_wr_o,  // CSR write broadcast
    input od_pkg::word_t dpc_i,  // PC of the next instruction
    output pc_wr_t dpc_wr_o,  // new next PC
    // TCM debug requesters
    output itcm_req_t itcm_req_o,  // ITCM request
    input logic itcm_gnt_i,  // accepted
    input itcm_rsp_t itcm_rsp_i,  // read data after the grant
    output dtcm_req_t xdtcm_req_o,  // X DTCM request
    input logic xdtcm_gnt_i,  // accepted
    input dtcm_rsp_t xdtcm_rsp_i,  // read data after the grant
    output dtcm_req_t ydtcm_req_o,  // Y DTCM request
    input logic ydtcm_gnt_i,  // accepted
    input dtcm_rsp_t ydtcm_rsp_i,  // read data after the grant
    output logic lb_inval_o,  // invalidate the loop buffer
    // BIU debug port
    output biu_req_t biu_req_o,  // request, held until gnt
    input logic biu_gnt_i,  // accepted
    input biu_rsp_t biu_rsp_i,  // response
    // Loop-buffer debug read port
    output logic lb_req_o,  // read one line
    output logic [LbIdxPW-1:0] lb_set_o,  // its set
    output logic [LbWayPW-1:0] lb_way_o,  // its way
    input logic lb_valid_i,  // response of the last read
    input od_pkg::line_addr_t lb_line_i,  // line address held
    input logic lb_v_i,  // valid bit
    input logic lb_e_i,  // executed bit
    input logic lb_l_i,  // lock bit
    input logic [63:0] lb_data_i,  // line data
    // The synchronized debug reset in the core clock (u_core.u_sync_dbg_live), for od_trace
    output logic dbg_live_o,  // 0: debug reset, at clock edges
    // Instruction cache inspection port (od_icache through od_dsp_top)
    output od_dbg_pkg::od_dbg_ic_req_t ic_rd_o,  // one read of the IC_SEL position
    input od_dbg_pkg::od_dbg_ic_rsp_t ic_rd_i  // its answer, two cycles later
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks (the submodules check the configuration)
  // -----------------------------------------------------------------------------------------------
  if (SyncStages < 2) begin : g_check_sync
    $error("od_dbg: SyncStages must be at least 2");
  end

  // -----------------------------------------------------------------------------------------------
  // APB slave (debug clock domain)
  // -----------------------------------------------------------------------------------------------
  logic           req_src_valid;
  logic           req_src_ready;
  od_dbg_req_t    req_src;
  logic           rsp_dst_valid;
  logic           rsp_dst_ready;
  od_dbg_rsp_t    rsp_dst;
  od_dbg_status_t status_core;
  od_dbg_status_t status_dbg;

  od_dbg_apb #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .dbg_req_t(od_dbg_req_t),
      .dbg_rsp_t(od_dbg_rsp_t)
  ) u_apb (
      .clk_i      (dbg_clk_i),
      .rst_ni     (dbg_rst_ni),
      .apb_req_i  (apb_req_i),
      .apb_rsp_o  (apb_rsp_o),
      .req_valid_o(req_src_valid),
      .req_ready_i(req_src_ready),
      .req_o      (req_src),
      .rsp_valid_i(rsp_dst_valid),
      .rsp_ready_o(rsp_dst_ready),
      .rsp_i      (rsp_dst),
      .status_i   (status_dbg)
  );

  // -----------------------------------------------------------------------------------------------
  // Crossings
  // -----------------------------------------------------------------------------------------------
  logic        req_dst_valid;
  logic        req_dst_ready;
  od_dbg_req_t req_dst;
  logic        rsp_src_valid;
  logic        rsp_src_ready;
  od_dbg_rsp_t rsp_src;

  od_cdc_handshake #(
      .T         (od_dbg_req_t),
      .SyncStages(SyncStages)
  ) u_req_cdc (
      .clk_src_i  (dbg_clk_i),
      .rst_src_ni (dbg_rst_ni),
      .src_valid_i(req_src_valid),
      .src_ready_o(req_src_ready),
      .src_data_i (req_src),
      .clk_dst_i  (clk_i),
      .rst_dst_ni (dbg_core_rst_ni),
      .dst_valid_o(req_dst_valid),
      .dst_ready_i(req_dst_ready),
      .dst_data_o (req_dst)
  );

  od_cdc_handshake #(
      .T         (od_dbg_rsp_t),
      .SyncStages(SyncStages)
  ) u_rsp_cdc (
      .clk_src_i  (clk_i),
      .rst_src_ni (dbg_core_rst_ni),
      .src_valid_i(rsp_src_valid),
      .src_ready_o(rsp_src_ready),
      .src_data_i (rsp_src),
      .clk_dst_i  (dbg_clk_i),
      .rst_dst_ni (dbg_rst_ni),
      .dst_valid_o(rsp_dst_valid),
      .dst_ready_i(rsp_dst_ready),
      .dst_data_o (rsp_dst)
  );

  // Core status: each bit is a level from a core-clock register
  od_sync #(
      .Stages    (SyncStages),
      .Width     ($bits(od_dbg_status_t)),
      .ResetValue('0)
  ) u_status_sync (
      .clk_i (dbg_clk_i),
      .rst_ni(dbg_rst_ni),
      .d_i   (status_core),
      .q_o   (status_dbg)
  );

  // -----------------------------------------------------------------------------------------------
  // Core-side debug control (core clock domain)
  // -----------------------------------------------------------------------------------------------
  od_dbg_core #(
      .Cfg         (Cfg),
      .dbg_req_t   (od_dbg_req_t),
      .dbg_rsp_t   (od_dbg_rsp_t),
      .rf_req_t    (rf_req_t),
      .rf_rsp_t    (rf_rsp_t),
      .pc_wr_t     (pc_wr_t),
      .acc_t       (acc_t),
      .csr_rd_req_t(csr_rd_req_t),
      .csr_wr_t    (csr_wr_t),
      .itcm_req_t  (itcm_req_t),
      .itcm_rsp_t  (itcm_rsp_t),
      .dtcm_req_t  (dtcm_req_t),
      .dtcm_rsp_t  (dtcm_rsp_t),
      .biu_req_t   (biu_req_t),
      .biu_rsp_t   (biu_rsp_t)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dbg_rst_ni   (dbg_core_rst_ni),
      .test_mode_i  (test_mode_i),
      .req_valid_i  (req_dst_valid),
      .req_ready_o  (req_dst_ready),
      .req_i        (req_dst),
      .rsp_valid_o  (rsp_src_valid),
      .rsp_ready_i  (rsp_src_ready),
      .rsp_o        (rsp_src),
      .status_o     (status_core),
      .halt_req_o   (halt_req_o),
      .step_o       (step_o),
      .irq_mask_o   (irq_mask_o),
      .halted_i     (halted_i),
      .issue_i      (issue_i),
      .pipe_empty_i (pipe_empty_i),
      .d_valid_i    (d_valid_i),
      .d_pc_i       (d_pc_i),
      .issue_block_o(issue_block_o),
      .e2_acc_i     (e2_acc_i),
      .wp_hit_o     (wp_hit_o),
      .wp_commit_i  (wp_commit_i),
      .ebreak_halt_o(ebreak_halt_o),
      .ebreak_i     (ebreak_i),
      .gpr_req_o    (gpr_req_o),
      .gpr_rsp_i    (gpr_rsp_i),
      .fpr_req_o    (fpr_req_o),
      .fpr_rsp_i    (fpr_rsp_i),
      .csr_rd_req_o (csr_rd_req_o),
      .csr_rd_we_o  (csr_rd_we_o),
      .csr_rdata_i  (csr_rdata_i),
      .csr_illegal_i(csr_illegal_i),
      .csr_wr_o     (csr_wr_o),
      .dpc_i        (dpc_i),
      .dpc_wr_o     (dpc_wr_o),
      .itcm_req_o   (itcm_req_o),
      .itcm_gnt_i   (itcm_gnt_i),
      .itcm_rsp_i   (itcm_rsp_i),
      .xdtcm_req_o  (xdtcm_req_o),
      .xdtcm_gnt_i  (xdtcm_gnt_i),
      .xdtcm_rsp_i  (xdtcm_rsp_i),
      .ydtcm_req_o  (ydtcm_req_o),
      .ydtcm_gnt_i  (ydtcm_gnt_i),
      .ydtcm_rsp_i  (ydtcm_rsp_i),
      .lb_inval_o   (lb_inval_o),
      .biu_req_o    (biu_req_o),
      .biu_gnt_i    (biu_gnt_i),
      .biu_rsp_i    (biu_rsp_i),
      .lb_req_o     (lb_req_o),
      .lb_set_o     (lb_set_o),
      .lb_way_o     (lb_way_o),
      .lb_valid_i   (lb_valid_i),
      .lb_line_i    (lb_line_i),
      .lb_v_i       (lb_v_i),
      .lb_e_i       (lb_e_i),
      .lb_l_i       (lb_l_i),
      .lb_data_i    (lb_data_i),
      .dbg_live_o   (dbg_live_o),
      .ic_rd_o      (ic_rd_o),
      .ic_rd_i      (ic_rd_i)
  );

endmodule
