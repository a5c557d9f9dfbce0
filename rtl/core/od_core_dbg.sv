// od_core_dbg: the debug glue of od_core (doc/debug.rst, Integration into the core): the halted
// state, the debug PC (the architectural next PC), the resume redirect and the multiplexers that
// give a halted core's register ports, CSR read port and CSR write broadcast to the debug unit.
// Function: halted_o is set in the cycle after a cycle with a halt request, E1, E2 and W empty,
// no interrupt entry between its take and its push (entry_busy_i) and no vector read pending
// (after a tail chain), and cleared in the cycle after the request drops; the cycle that clears
// it has od_trap register a REDIR_DEBUG redirect to the debug PC, which od_core_fe treats like
// every trap redirect (align flush, fetch-side loop state rebuilt from the committed loops). The
// debug PC follows the retire record's next PC of every instruction leaving W, the trap entry,
// the handler address at a push or at the handler redirect of a vector read, the EBREAK itself
// when it halts, and a debug write; it reads the boot address until the first of these after a
// reset. While halted (E1, E2 and W empty, nothing issues) register-file write port 0, dynamic
// flag port 0, the FLW port of the FPR file, the E1 CSR read port and the W CSR write broadcast
// take the debug requests instead of the pipeline's (multiplexed on the halted register).
// Latency: halted_o one cycle after the condition; the resume redirect one cycle after the
// release; register accesses in the request cycle (reads combinational, writes at its edge).
// Handshakes: the debug ports are one-cycle requests (od_dbg_access), used only while halted.
module od_core_dbg
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg      = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             rf_req_t = od_dbg_pkg::od_dbg_rf_req_t,
    parameter type             rf_rsp_t = od_dbg_pkg::od_dbg_rf_rsp_t,
    parameter type             pc_wr_t  = od_dbg_pkg::od_dbg_pc_wr_t
) (
    // Clock and reset
    input  logic                 clk_i,             // core clock
    input  logic                 rst_ni,            // core reset, active low
    input  word_t                boot_addr_i,       // first fetch address
    // Run control (od_dbg)
    input  logic                 halt_req_i,        // stop issue, drain, halt
    output logic                 halted_o,          // halted (register)
    // Pipeline state (registers)
    input  logic                 pipe_empty_i,      // E1, E2 and W are empty
    input  logic                 entry_busy_i,      // interrupt entry before its push
    // Redirects to fetch
    // the redirect's PC is read by an assertion only
    /* verilator lint_off UNUSEDSIGNAL */
    input  od_redirect_t         redirect_trap_i,   // od_trap's registered redirect
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 resume_o,          // the halt ends: od_trap redirects to dpc_o
    input  logic                 vec_valid_i,       // handler redirect of a vector read
    input  word_t                vec_pc_i,          // handler address (held register)
    // Events that set the next PC
    input  logic                 w_retire_i,        // an instruction leaves W
    input  word_t                w_next_pc_i,       // next PC of the youngest leaving W
    input  logic                 trap_enter_i,      // exception entry (od_trap)
    input  word_t                mtvec_i,           // its address
    input  logic                 irq_enter_i,       // interrupt push (od_trap)
    input  logic                 ebreak_i,          // an EBREAK in W halts (no commit)
    input  word_t                ebreak_pc_i,       // its PC
    // Debug PC
    output word_t                dpc_o,             // PC of the next instruction
    output logic                 arch_pc_wr_o,      // od_trap's next PC takes dpc_o
    input  pc_wr_t               dpc_wr_i,          // debug write of the next PC
    // GPR and FPR access: read port 0 of both files (od_core_id), write ports here
    input  rf_req_t              gpr_req_i,         // GPR read or write
    output rf_rsp_t              gpr_rsp_o,         // its value
    input  word_t                gpr_rdata_i,       // read port 0 of od_regfile
    input  rf_req_t              fpr_req_i,         // FPR read or write
    output rf_rsp_t              fpr_rsp_o,         // its value
    input  word_t                fpr_rdata_i,       // read port 0 of od_fpr_file
    // GPR write ports: W in, register file out (port 0 multiplexed)
    input  logic           [2:0] w_rf_we_i,         // slot 0, slot 1, rd_y
    input  reg_idx_t       [2:0] w_rf_waddr_i,      // register
    input  word_t          [2:0] w_rf_wdata_i,      // value
    output logic           [2:0] rf_we_o,           // to od_regfile
    output reg_idx_t       [2:0] rf_waddr_o,
    output word_t          [2:0] rf_wdata_o,
    // Dynamic-flag write ports: W in, branch file out (port 0 multiplexed)
    input  logic           [2:0] w_df_we_i,         // in program order
    input  reg_idx_t       [2:0] w_df_waddr_i,      // register
    input  od_dflags_t     [2:0] w_df_flags_i,      // its flags
    output logic           [2:0] df_we_o,           // to od_branch_file
    output reg_idx_t       [2:0] df_waddr_o,
    output od_dflags_t     [2:0] df_flags_o,
    // FLW write port of the FPR file (multiplexed)
    input  logic                 w_fl_we_i,         // FLW commits
    input  reg_idx_t             w_fl_waddr_i,      // its FPR
    input  word_t                w_fl_wdata_i,      // its data
    output logic                 fl_we_o,           // to od_fpr_file
    output reg_idx_t             fl_waddr_o,
    output word_t                fl_wdata_o,
    // CSR bus: E1 read port and W write broadcast (multiplexed)
    input  od_csr_rd_req_t       e1_csr_rd_req_i,   // od_core_ex read request
    input  logic                 e1_csr_rd_we_i,    // it also writes
    input  od_csr_rd_req_t       dbg_csr_rd_req_i,  // debug read and legality check
    input  logic                 dbg_csr_rd_we_i,   // the debug access writes
    output od_csr_rd_req_t       csr_rd_req_o,      // to od_csr and the CSR units
    output logic                 csr_rd_we_o,
    input  od_csr_wr_t           w_csr_wr_i,        // od_core_wb committed write
    input  od_csr_wr_t           dbg_csr_wr_i,      // debug write
    output od_csr_wr_t           csr_wr_o           // broadcast to od_csr and the units
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_core_dbg: illegal configuration");
  end
  localparam int unsigned RfReqW = $bits(rf_req_t);
  localparam int unsigned RfReqRef = $bits(od_dbg_pkg::od_dbg_rf_req_t);
  localparam int unsigned RfRspW = $bits(rf_rsp_t);
  localparam int unsigned RfRspRef = $bits(od_dbg_pkg::od_dbg_rf_rsp_t);
  localparam int unsigned PcWrW = $bits(pc_wr_t);
  localparam int unsigned PcWrRef = $bits(od_dbg_pkg::od_dbg_pc_wr_t);

  if ((RfReqW != RfReqRef) || (RfRspW != RfRspRef) || (PcWrW != PcWrRef)) begin : g_check_types
    $error("od_core_dbg: port types must have the layout of the od_dbg_pkg structs");
  end

  // -----------------------------------------------------------------------------------------------
  // Vector read pending: between a REDIR_VECTOR redirect and the handler redirect of its vector
  // read the handler address is unknown. An entry is covered by entry_busy_i until its push; a
  // tail chain has no push, so the halt also waits for this flag.
  // -----------------------------------------------------------------------------------------------
  logic vec_pend_q;
  logic vec_pend_d;

  always_comb begin : p_vec_pend
    vec_pend_d = vec_pend_q;
    if (redirect_trap_i.valid) begin
      vec_pend_d = (redirect_trap_i.cause == REDIR_VECTOR);
    end else if (vec_valid_i) begin
      vec_pend_d = 1'b0;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Halted state and the resume redirect
  // -----------------------------------------------------------------------------------------------
  logic halted_q;
  logic halted_d;
  logic resume;  // the cycle that clears the halted state

  always_comb begin : p_halted
    halted_d = halted_q;
    if (halted_q) begin
      halted_d = halt_req_i;
    end else if (halt_req_i && pipe_empty_i && !entry_busy_i && !vec_pend_q) begin
      halted_d = 1'b1;
    end
  end

  assign resume = halted_q && !halt_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_state
    if (!rst_ni) begin
      halted_q   <= 1'b0;
      vec_pend_q <= 1'b0;
    end else begin
      halted_q   <= halted_d;
      vec_pend_q <= vec_pend_d;
    end
  end

  assign halted_o = halted_q;

  // -----------------------------------------------------------------------------------------------
  // Debug PC: the next PC in program order. An update that comes with an instruction leaving W
  // (a trap entry, the EBREAK) overrides its retire record, which names the same instruction.
  // -----------------------------------------------------------------------------------------------
  logic  boot_q;  // no update since reset: the debug PC is the boot address
  word_t next_pc_q;
  word_t next_pc_d;
  logic  next_pc_we;

  always_comb begin : p_next_pc
    next_pc_we = 1'b1;
    next_pc_d  = w_next_pc_i;
    if (dpc_wr_i.we) begin
      next_pc_d = {dpc_wr_i.pc[XLEN-1:1], 1'b0};
    end else if (ebreak_i) begin
      next_pc_d = ebreak_pc_i;
    end else if (trap_enter_i) begin
      next_pc_d = mtvec_i;
    end else if (irq_enter_i || vec_valid_i) begin
      next_pc_d = vec_pc_i;
    end else if (!w_retire_i) begin
      next_pc_we = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_boot
    if (!rst_ni) begin
      boot_q <= 1'b1;
    end else if (next_pc_we) begin
      boot_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : p_next_pc_q
    if (next_pc_we) begin
      next_pc_q <= next_pc_d;
    end
  end

  assign dpc_o        = boot_q ? boot_addr_i : next_pc_q;

  // od_trap's next PC (the return PC of an interrupt taken before the next instruction leaves W)
  // follows: the boot address, and the debug PC at a resume, which a debug write may have moved.
  assign arch_pc_wr_o = boot_q || resume;

  assign resume_o     = resume;

  // -----------------------------------------------------------------------------------------------
  // Register files: read port 0 serves the debug index while halted (od_core_id); the write
  // ports 0 take the debug write. The dynamic flags of a written GPR follow its value (z, s;
  // v = 0), as for every GPR write.
  // -----------------------------------------------------------------------------------------------
  logic gpr_wr;
  logic fpr_wr;

  assign gpr_wr = halted_q && gpr_req_i.valid && gpr_req_i.we;
  assign fpr_wr = halted_q && fpr_req_i.valid && fpr_req_i.we;

  always_comb begin : p_rsp
    gpr_rsp_o       = '0;
    gpr_rsp_o.err   = 1'b0;
    gpr_rsp_o.rdata = gpr_rdata_i;
    fpr_rsp_o       = '0;
    fpr_rsp_o.err   = 1'b0;
    fpr_rsp_o.rdata = fpr_rdata_i;
  end

  always_comb begin : p_rf_mux
    rf_we_o    = w_rf_we_i;
    rf_waddr_o = w_rf_waddr_i;
    rf_wdata_o = w_rf_wdata_i;
    df_we_o    = w_df_we_i;
    df_waddr_o = w_df_waddr_i;
    df_flags_o = w_df_flags_i;
    if (halted_q) begin
      rf_we_o[0]      = gpr_wr;
      rf_waddr_o[0]   = gpr_req_i.idx;
      rf_wdata_o[0]   = gpr_req_i.wdata;
      df_we_o[0]      = gpr_wr && (gpr_req_i.idx != '0);
      df_waddr_o[0]   = gpr_req_i.idx;
      df_flags_o[0].z = (gpr_req_i.wdata == '0);
      df_flags_o[0].s = gpr_req_i.wdata[XLEN-1];
      df_flags_o[0].v = 1'b0;
    end
  end

  always_comb begin : p_fl_mux
    if (halted_q) begin
      fl_we_o    = fpr_wr;
      fl_waddr_o = fpr_req_i.idx;
      fl_wdata_o = fpr_req_i.wdata;
    end else begin
      fl_we_o    = w_fl_we_i;
      fl_waddr_o = w_fl_waddr_i;
      fl_wdata_o = w_fl_wdata_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // CSR bus: E1 and W are empty while halted, so the debug access owns the read port and the
  // write broadcast (od_csr's machine-privilege legality output answers it).
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_csr_mux
    if (halted_q) begin
      csr_rd_req_o = dbg_csr_rd_req_i;
      csr_rd_we_o  = dbg_csr_rd_we_i;
      csr_wr_o     = dbg_csr_wr_i;
    end else begin
      csr_rd_req_o = e1_csr_rd_req_i;
      csr_rd_we_o  = e1_csr_rd_we_i;
      csr_wr_o     = w_csr_wr_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_halted_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_q |-> pipe_empty_i)
  else $error("od_core_dbg: an instruction in E1, E2 or W while halted");

  a_resume_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resume |-> !redirect_trap_i.valid)
  else $error("od_core_dbg: trap-unit redirect in the resume cycle");

  a_resume_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resume |=> (redirect_trap_i.valid && (redirect_trap_i.cause == REDIR_DEBUG) &&
                (redirect_trap_i.pc == $past(
      dpc_o
  ))))
  else $error("od_core_dbg: no debug redirect to the debug PC after the resume");

  a_halted_no_pipe_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    halted_q |-> !(w_rf_we_i != '0 || w_fl_we_i || w_csr_wr_i.we || e1_csr_rd_req_i.re))
  else $error("od_core_dbg: pipeline register or CSR access while halted");

  a_dbg_ports_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gpr_req_i.valid || fpr_req_i.valid || dbg_csr_rd_req_i.re || dbg_csr_wr_i.we ||
     dpc_wr_i.we) |-> halted_q)
  else $error("od_core_dbg: debug register access of a running core");

  a_no_retire_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_q |-> !(w_retire_i || ebreak_i))
  else $error("od_core_dbg: an instruction left W while halted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
