// od_dbg_core: core-side debug control in the core clock domain (doc/debug.rst). It serves the
// requests that od_dbg_apb sends through the request crossing and answers through the response
// crossing, and drives od_core's run-control, breakpoint, watchpoint and register-access ports,
// the debug requesters of the three TCM arbiters, the BIU debug port and the loop-buffer debug
// read port.
// Function: od_dbg_exec executes the requests and holds the configuration; od_dbg_run is the run
// control with the breakpoint and watchpoint compares; od_dbg_access performs the operations on
// the core's ports. Resets: rst_ni is the core-domain reset, dbg_rst_ni the debug reset released
// in this clock. The crossings and od_dbg_exec see only the debug reset, so a core reset loses no
// crossing word and keeps breakpoints, watchpoints and halt on reset. Everything that drives the
// running core (configuration, run control, access port) sees the debug reset only through
// u_sync_dbg_live, at clock edges (the run control one cycle after the others), and the run
// control and access port the core reset too. The reset-domain crossings between the two sides
// pass the common cells: u_sync_rdc (halted, halt request) into od_dbg_exec, and the operation
// handshake u_op_hs (od_rdc_handshake) from od_dbg_exec to od_dbg_access, whose request and
// answer registers are held while the other side reads them. State reset only when both resets
// are asserted uses the combined reset u_rst_both (od_rst_both).
// Latency: see the submodules; halt_req_o follows a halt event by one cycle, issue_block_o and
// wp_hit_o are combinational from registered core state.
// Handshakes: crossings valid/ready; core ports as specified in doc/debug.rst.
module od_dbg_core
  import od_dbg_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  type             dbg_req_t    = od_dbg_pkg::od_dbg_req_t,
    parameter  type             dbg_rsp_t    = od_dbg_pkg::od_dbg_rsp_t,
    parameter  type             rf_req_t     = od_dbg_pkg::od_dbg_rf_req_t,
    parameter  type             rf_rsp_t     = od_dbg_pkg::od_dbg_rf_rsp_t,
    parameter  type             pc_wr_t      = od_dbg_pkg::od_dbg_pc_wr_t,
    parameter  type             acc_t        = od_dbg_pkg::od_dbg_acc_t,
    parameter  type             csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter  type             csr_wr_t     = od_pkg::od_csr_wr_t,
    parameter  type             itcm_req_t   = od_tcm_pkg::od_itcm_req_t,
    parameter  type             itcm_rsp_t   = od_tcm_pkg::od_itcm_rsp_t,
    parameter  type             dtcm_req_t   = od_tcm_pkg::od_dtcm_req_t,
    parameter  type             dtcm_rsp_t   = od_tcm_pkg::od_dtcm_rsp_t,
    parameter  type             biu_req_t    = od_dbg_pkg::od_dbg_biu_req_t,
    parameter  type             biu_rsp_t    = od_dbg_pkg::od_dbg_biu_rsp_t,
    localparam int unsigned     NumWp        = (Cfg.num_watchpoints > 0) ? Cfg.num_watchpoints : 1,
    localparam int unsigned     LbSets       = Cfg.lb_lines / Cfg.lb_ways,
    localparam int unsigned     LbIdxPW      = ($clog2(LbSets) > 0) ? $clog2(LbSets) : 1,
    localparam int unsigned     LbWayPW      = ($clog2(Cfg.lb_ways) > 0) ? $clog2(Cfg.lb_ways) : 1
) (
    // Clock and resets
    input logic clk_i,  // core clock
    input logic rst_ni,  // core-domain reset
    input logic dbg_rst_ni,  // debug reset, released in clk_i
    input logic test_mode_i,  // scan test: the combined reset follows its inputs
    // Request crossing (destination side)
    input logic req_valid_i,  // a request is presented
    output logic req_ready_o,  // the request is taken
    input dbg_req_t req_i,  // the request
    // Response crossing (source side)
    output logic rsp_valid_o,  // the response is presented
    input logic rsp_ready_i,  // the crossing is free
    output dbg_rsp_t rsp_o,  // the response
    // Status toward the debug clock domain (registered; one od_sync bit each)
    output od_dbg_status_t status_o,  // halted, halt request, reset
    // Run control (od_core)
    output logic halt_req_o,  // stop issue, drain, halt
    output logic step_o,  // a step is in progress
    output logic irq_mask_o,  // take no interrupt
    input logic halted_i,  // the core is halted (register)
    input logic issue_i,  // D issued an instruction
    input logic pipe_empty_i,  // E1, E2 and W are empty
    // Breakpoints: D bundle ([0] older)
    input logic [1:0] d_valid_i,  // bundle position valid
    input od_pkg::word_t [1:0] d_pc_i,  // its PC
    output logic [1:0] issue_block_o,  // the position may not issue
    // Watchpoints: slot-0 access in E2 and its commit at W
    input acc_t e2_acc_i,  // access performed in E2
    output logic [NumWp-1:0] wp_hit_o,  // watchpoint n matches it
    input logic [NumWp-1:0] wp_commit_i,  // a hit instruction commits
    // EBREAK halt (CTRL.EBREAK_HALT): configuration to the core, event from W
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
    // TCM debug requesters (od_tcm_arb debug ports)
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
    // Loop-buffer debug read port (od_loop_buffer)
    output logic lb_req_o,  // read one line
    output logic [LbIdxPW-1:0] lb_set_o,  // its set
    output logic [LbWayPW-1:0] lb_way_o,  // its way
    input logic lb_valid_i,  // response of last cycle's read
    input od_pkg::line_addr_t lb_line_i,  // line address held
    input logic lb_v_i,  // valid bit
    input logic lb_e_i,  // executed bit
    input logic lb_l_i,  // lock bit
    input logic [63:0] lb_data_i,  // line data
    // The synchronized debug reset, for the trace window's register block
    output logic dbg_live_o,  // 0: debug reset, at clock edges
    // Instruction cache inspection port (od_icache through od_dsp_top)
    output od_dbg_pkg::od_dbg_ic_req_t ic_rd_o,  // one read of the IC_SEL position
    input od_dbg_pkg::od_dbg_ic_rsp_t ic_rd_i  // its answer, two cycles later
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_dbg_core: illegal configuration");
  end
  localparam int unsigned AccW = $bits(acc_t);
  localparam int unsigned AccRef = $bits(od_dbg_acc_t);

  if (AccW != AccRef) begin : g_check_acc
    $error("od_dbg_core: acc_t must have the layout of od_dbg_pkg::od_dbg_acc_t");
  end

  localparam int unsigned NumBp = (Cfg.num_breakpoints > 0) ? Cfg.num_breakpoints : 1;

  // -----------------------------------------------------------------------------------------------
  // Resets. The run control and the access port follow both the core and the debug reset: a
  // core reset ends a halt or step and abandons an operation, a debug reset releases a halted
  // core and drops the result of an operation. State that only both resets together reset (the
  // configuration, the synchronized debug reset, the handshake's tags and synchronizers) uses
  // the combined reset, which asserts and releases at clock edges: the OR of the two resets
  // could pulse for a moment when one is released as the other asserts.
  // -----------------------------------------------------------------------------------------------
  logic rst_both_n;  // core and debug reset together (od_rst_both)
  logic dbg_up_q;  // the debug side is out of reset (debug reset only)
  logic dbg_live;  // dbg_up_q synchronized: 0 from two cycles after a debug reset
  logic run_live_q;  // dbg_live one cycle later (run control)

  od_rst_both #(
      .Stages(2)
  ) u_rst_both (
      .clk_i      (clk_i),
      .rst_a_ni   (rst_ni),
      .rst_b_ni   (dbg_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_both_n)
  );

  always_ff @(posedge clk_i or negedge dbg_rst_ni) begin : p_dbg_up
    if (!dbg_rst_ni) begin
      dbg_up_q <= 1'b0;
    end else begin
      dbg_up_q <= 1'b1;
    end
  end

  // Reset-domain crossing toward the core: the running core samples the configuration (EBREAK
  // halt, halt on reset, breakpoints, watchpoints), the run control (halt request, step,
  // interrupt mask, issue block) and the access port's requests, so a debug reset alone reaches
  // them only through this synchronizer and takes effect at a clock edge. It is reset only by the
  // combined reset, while both resets are asserted and the core is in reset as well.
  od_sync #(
      .Stages    (2),
      .Width     (1),
      .ResetValue(1'b0)
  ) u_sync_dbg_live (
      .clk_i (clk_i),
      .rst_ni(rst_both_n),
      .d_i   (dbg_up_q),
      .q_o   (dbg_live)
  );

  assign dbg_live_o = dbg_live;

  // The run control follows one cycle after the configuration: an EBREAK that the core takes
  // as a halt (EBREAK_HALT still set) in the last cycle before the configuration is cleared
  // still raises the halt request, which the run control then drops, so the core resumes at the
  // EBREAK and traps on it; no EBREAK is lost between the two clears.
  always_ff @(posedge clk_i or negedge rst_both_n) begin : p_run_live
    if (!rst_both_n) begin
      run_live_q <= 1'b0;
    end else begin
      run_live_q <= dbg_live;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Reset-domain crossing into od_dbg_exec: the halted state and the halt request, which a core
  // reset changes asynchronously, pass two flops reset by the debug reset. The core's
  // out-of-reset flag comes through the operation handshake (u_op_hs).
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned RdcW = 2;

  logic            halt_req;
  logic [RdcW-1:0] rdc_q;
  logic            halted_s;
  logic            halt_req_s;

  assign {halted_s, halt_req_s} = rdc_q;

  od_sync #(
      .Stages    (2),
      .Width     (RdcW),
      .ResetValue(RdcW'(0))
  ) u_sync_rdc (
      .clk_i (clk_i),
      .rst_ni(dbg_rst_ni),
      .d_i   ({halted_i, halt_req}),
      .q_o   (rdc_q)
  );

  // -----------------------------------------------------------------------------------------------
  // Request executor and configuration
  // -----------------------------------------------------------------------------------------------
  logic                          core_live_s;  // the core is out of reset (synchronized)
  logic                          op_idle;  // an operation may be started
  logic                          op_go;  // od_dbg_exec starts an operation
  od_dbg_op_t                    op;  // the operation word, od_dbg_exec side
  logic                          op_end;  // the operation ends (od_dbg_exec side)
  logic                          op_ok;  // ... with its result
  od_dbg_rsp_t                   op_res;  // the result, od_dbg_exec side
  logic                          op_take;  // od_dbg_access accepts the operation
  od_dbg_op_t                    op_acc;  // the operation word, od_dbg_access side
  logic                          op_done;  // od_dbg_access completes it
  od_dbg_rsp_t                   op_rsp;  // its result
  logic                          halt_on_reset;
  logic                          ebreak_halt;
  logic        [NumBp-1:0][31:0] bp;
  logic        [NumWp-1:0][31:0] wp_addr;
  logic        [NumWp-1:0][31:0] wp_mask;
  logic        [NumWp-1:0][ 1:0] wp_ctrl;

  od_dbg_exec #(
      .Cfg      (Cfg),
      .dbg_req_t(dbg_req_t),
      .dbg_rsp_t(dbg_rsp_t)
  ) u_exec (
      .clk_i          (clk_i),
      .rst_ni         (dbg_rst_ni),
      .cfg_rst_ni     (rst_both_n),
      .dbg_live_i     (dbg_live),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_i          (req_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_ready_i    (rsp_ready_i),
      .rsp_o          (rsp_o),
      .core_live_i    (core_live_s),
      .halted_i       (halted_s),
      .halt_req_i     (halt_req_s),
      .op_idle_i      (op_idle),
      .op_go_o        (op_go),
      .op_o           (op),
      .op_end_i       (op_end),
      .op_ok_i        (op_ok),
      .op_err_i       (op_res.err),
      .op_rdata_i     (op_res.rdata),
      .halt_on_reset_o(halt_on_reset),
      .ebreak_halt_o  (ebreak_halt),
      .bp_o           (bp),
      .wp_addr_o      (wp_addr),
      .wp_mask_o      (wp_mask),
      .wp_ctrl_o      (wp_ctrl),
      .status_o       (status_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Run control, breakpoints and watchpoints
  // -----------------------------------------------------------------------------------------------
  logic        cmd_halt;
  logic        cmd_resume;
  logic        cmd_step;
  logic [31:0] cause;

  od_dbg_run #(
      .Cfg(Cfg)
  ) u_run (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dbg_live_i     (run_live_q),
      .cmd_halt_i     (cmd_halt),
      .cmd_resume_i   (cmd_resume),
      .cmd_step_i     (cmd_step),
      .halt_on_reset_i(halt_on_reset),
      .bp_i           (bp),
      .wp_addr_i      (wp_addr),
      .wp_mask_i      (wp_mask),
      .wp_ctrl_i      (wp_ctrl),
      .halt_req_o     (halt_req),
      .step_o         (step_o),
      .irq_mask_o     (irq_mask_o),
      .halted_i       (halted_i),
      .issue_i        (issue_i),
      .pipe_empty_i   (pipe_empty_i),
      .d_valid_i      (d_valid_i),
      .d_pc_i         (d_pc_i),
      .issue_block_o  (issue_block_o),
      .e2_acc_i       (od_dbg_acc_t'(e2_acc_i)),
      .wp_hit_o       (wp_hit_o),
      .wp_commit_i    (wp_commit_i),
      .ebreak_i       (ebreak_i),
      .cause_o        (cause)
  );

  assign halt_req_o    = halt_req;
  assign ebreak_halt_o = ebreak_halt;

  // -----------------------------------------------------------------------------------------------
  // Operation handshake (doc/common.rst, Reset-domain handshake): od_dbg_exec (debug reset) is
  // the requester, od_dbg_access (core reset) the responder. The operation word is held in the
  // cell's request register from the start, the result in its answer register while its done
  // flag may be seen; start and tag cross in Gray order and are taken from the settled
  // synchronized state; the access port sees the debug reset as dbg_live (clock edges).
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned OpW = $bits(od_dbg_op_t);
  localparam int unsigned ResW = $bits(od_dbg_rsp_t);

  /* verilator lint_off PINCONNECTEMPTY */
  od_rdc_handshake #(
      .ReqW  (OpW),
      .RspW  (ResW),
      .Stages(2)
  ) u_op_hs (
      .clk_i         (clk_i),
      .rst_src_ni    (dbg_rst_ni),
      .rst_dst_ni    (rst_ni),
      .rst_both_ni   (rst_both_n),
      .src_idle_o    (op_idle),
      .src_start_i   (op_go),
      .src_req_i     (op),
      .src_busy_o    (),
      .src_end_o     (op_end),
      .src_ok_o      (op_ok),
      .src_rsp_o     (op_res),
      .src_dst_live_o(core_live_s),
      .dst_src_live_i(dbg_live),
      .dst_ready_i   (1'b1),
      .dst_take_o    (op_take),
      .dst_req_o     (op_acc),
      .dst_busy_o    (),
      .dst_done_i    (op_done),
      .dst_rsp_i     (op_rsp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // -----------------------------------------------------------------------------------------------
  // Core access port
  // -----------------------------------------------------------------------------------------------
  od_dbg_access #(
      .Cfg         (Cfg),
      .rf_req_t    (rf_req_t),
      .rf_rsp_t    (rf_rsp_t),
      .pc_wr_t     (pc_wr_t),
      .csr_rd_req_t(csr_rd_req_t),
      .csr_wr_t    (csr_wr_t),
      .itcm_req_t  (itcm_req_t),
      .itcm_rsp_t  (itcm_rsp_t),
      .dtcm_req_t  (dtcm_req_t),
      .dtcm_rsp_t  (dtcm_rsp_t),
      .biu_req_t   (biu_req_t),
      .biu_rsp_t   (biu_rsp_t)
  ) u_access (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dbg_live_i   (dbg_live),
      .op_take_i    (op_take),
      .op_i         (op_acc),
      .op_done_o    (op_done),
      .op_err_o     (op_rsp.err),
      .op_rdata_o   (op_rsp.rdata),
      .cmd_halt_o   (cmd_halt),
      .cmd_resume_o (cmd_resume),
      .cmd_step_o   (cmd_step),
      .cause_i      (cause),
      .halted_i     (halted_i),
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
      .ic_rd_o      (ic_rd_o),
      .ic_rd_i      (ic_rd_i)
  );

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // The core's halted state and the halt request: halted only while requested, except the cycle
  // in which the core sees the release.
  a_halted_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_i && !halt_req |=> !halted_i)
  else $error("od_dbg_core: the core stayed halted after the release");

  // A debug reset alone clears the controls that the core samples at the clock edges after the
  // synchronizer shows it: the configuration first, the run control one cycle later.
  a_dbg_reset_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !run_live_q |=> !halt_req && !ebreak_halt && (issue_block_o == '0 || halted_i))
  else $error("od_dbg_core: run control or configuration not cleared by the debug reset");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
