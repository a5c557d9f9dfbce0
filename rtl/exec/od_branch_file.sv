// od_branch_file: static flags f0..f7 and per-GPR dynamic flags (z, s, v), the CSRs odflags and
// odgprsat, the predicate evaluator and the flag-logic evaluator.
// Function: committed state only; every write arrives when its instruction leaves W. Static flag
// ports (compare and flag-logic results) and GPR flag ports are in program order: a higher port
// is younger and wins on the same flag or register. The CSR write of the same cycle (a
// serializing instruction, alone in W) is applied after the GPR flag write of that instruction.
// x0 reads z = 1, s = 0, v = 0 and is never written.
// Latency: writes take effect at the clock edge ending W; the D read ports show committed state
// (od_core forwards E1/E2/W flags itself). The CSR read answers combinationally in E1. The
// predicate and flag-logic evaluators are combinational for E1 on forwarded flags.
// odflags [11:8] are the accumulator V flags, owned by od_mac (acc_v_i): the branch file places
// them into its read data (one responder per CSR number) and od_mac takes their writes.
// Shadow stack: the committed flags are the saved context (ss_*_o); a restore (ss_restore_i)
// loads them at the end of a cycle in which no flag write commits.
module od_branch_file
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter type csr_rd_rsp_t = od_pkg::od_csr_rd_rsp_t,
    parameter type csr_wr_t = od_pkg::od_csr_wr_t,
    localparam int unsigned GprWrPorts = 3  // slot 0, slot 1, second write of the dual load
) (
    input  logic                              clk_i,         // clock
    input  logic                              rst_ni,        // asynchronous reset, active low
    // Static flag writes (W), program order
    input  logic        [  NUM_SLOT-1:0]      sf_we_i,       // a flag write commits
    input  sflag_idx_t  [  NUM_SLOT-1:0]      sf_idx_i,      // flag index fd
    input  logic        [  NUM_SLOT-1:0]      sf_val_i,      // flag value
    // GPR dynamic flag writes (W), program order
    input  logic        [GprWrPorts-1:0]      gpr_we_i,      // a GPR write commits
    input  reg_idx_t    [GprWrPorts-1:0]      gpr_waddr_i,   // its register (x0 ignored)
    input  od_dflags_t  [GprWrPorts-1:0]      gpr_dflags_i,  // its flags
    // CSR bus
    // The hit decode ignores re: the merge in od_csr qualifies it (doc/trap.rst).
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_rd_req_t                       csr_rd_req_i,  // E1 read request
    /* verilator lint_on UNUSEDSIGNAL */
    output csr_rd_rsp_t                       csr_rd_rsp_o,  // hit and data for odflags/odgprsat
    input  csr_wr_t                           csr_wr_i,      // W write broadcast
    input  logic        [   NUM_ACC-1:0]      acc_v_i,       // od_mac V flags, odflags [11:8]
    // Read ports (D)
    output logic        [ NUM_SFLAG-1:0]      sflags_o,      // committed static flags
    input  reg_idx_t    [  NUM_SLOT-1:0]      pr_idx_i,      // predicate register per slot
    output od_dflags_t  [  NUM_SLOT-1:0]      pr_dflags_o,   // its committed dynamic flags
    // Predicate evaluator (E1, combinational)
    input  logic        [  NUM_SLOT-1:0][4:0] pe_pred_i,     // predicate field per slot
    input  logic        [ NUM_SFLAG-1:0]      e1_sflags_i,   // static flags forwarded to E1
    input  od_dflags_t  [  NUM_SLOT-1:0]      pe_dflags_i,   // forwarded predicate-register flags
    output logic        [  NUM_SLOT-1:0]      pe_true_o,     // the predicate holds
    // Flag-logic evaluator (E1, combinational, on e1_sflags_i)
    input  od_flog_op_e [  NUM_SLOT-1:0]      fl_op_i,       // operation
    input  sflag_idx_t  [  NUM_SLOT-1:0]      fl_fs1_i,      // first source flag
    input  sflag_idx_t  [  NUM_SLOT-1:0]      fl_fs2_i,      // second source flag
    output logic        [  NUM_SLOT-1:0]      fl_result_o,   // result bit
    // Shadow stack (od_trap): committed flags, restore at the end of the cycle
    output logic        [ NUM_SFLAG-1:0]      ss_sflags_o,   // static flags
    output logic        [   NUM_GPR-1:0]      ss_gpr_z_o,    // z of x[i] (bit 0 is 0)
    output logic        [   NUM_GPR-1:0]      ss_gpr_s_o,    // s of x[i] (bit 0 is 0)
    output logic        [   NUM_GPR-1:0]      ss_gpr_v_o,    // v of x[i] (bit 0 is 0)
    input  logic                              ss_restore_i,  // load the flags below
    input  logic        [ NUM_SFLAG-1:0]      ss_sflags_i,   // static flags
    // bit 0 (x0) of the saved vectors is constant and not loaded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [   NUM_GPR-1:0]      ss_gpr_z_i,    // z of x[i]
    input  logic        [   NUM_GPR-1:0]      ss_gpr_s_i,    // s of x[i]
    input  logic        [   NUM_GPR-1:0]      ss_gpr_v_i     // v of x[i]
    /* verilator lint_on UNUSEDSIGNAL */
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_branch_file: illegal configuration");
  end
  if ($bits(
          csr_rd_req_t
      ) != $bits(
          od_csr_rd_req_t
      ) || $bits(
          csr_rd_rsp_t
      ) != $bits(
          od_csr_rd_rsp_t
      ) || $bits(
          csr_wr_t
      ) != $bits(
          od_csr_wr_t
      )) begin : g_check_types
    $error("od_branch_file: CSR bus types must have the layout of the od_pkg structs");
  end

  // Predicate field layout
  localparam int unsigned PredStatic = 4;  // 1: static flag
  localparam int unsigned PredInvert = 3;  // invert the condition

  // odflags layout
  localparam int unsigned OdflagsAccLsb = 8;

  // -----------------------------------------------------------------------------------------------
  // CSR write decode (W)
  // -----------------------------------------------------------------------------------------------
  logic csr_wr_flags;
  logic csr_wr_gprsat;

  assign csr_wr_flags  = csr_wr_i.we & (csr_wr_i.addr == od_isa_pkg::CSR_ODFLAGS);
  assign csr_wr_gprsat = csr_wr_i.we & (csr_wr_i.addr == od_isa_pkg::CSR_ODGPRSAT);

  // -----------------------------------------------------------------------------------------------
  // Static flags
  // -----------------------------------------------------------------------------------------------
  logic [NUM_SFLAG-1:0] sflag_q;
  logic [NUM_SFLAG-1:0] sflag_d;

  always_comb begin
    sflag_d = sflag_q;
    for (int unsigned p = 0; p < NUM_SLOT; p++) begin
      if (sf_we_i[p]) begin
        sflag_d[sf_idx_i[p]] = sf_val_i[p];
      end
    end
    if (csr_wr_flags) begin
      sflag_d = csr_wr_i.wdata[NUM_SFLAG-1:0];
    end
    if (ss_restore_i) begin
      sflag_d = ss_sflags_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sflag_q <= '0;
    end else begin
      sflag_q <= sflag_d;
    end
  end

  assign sflags_o = sflag_q;

  // -----------------------------------------------------------------------------------------------
  // GPR dynamic flags (x1..x31; x0 is constant)
  // -----------------------------------------------------------------------------------------------
  od_dflags_t [NUM_GPR-1:1] dflag_q;
  od_dflags_t [NUM_GPR-1:1] dflag_d;

  always_comb begin
    dflag_d = dflag_q;
    for (int unsigned p = 0; p < GprWrPorts; p++) begin
      if (gpr_we_i[p] && (gpr_waddr_i[p] != '0)) begin
        dflag_d[gpr_waddr_i[p]] = gpr_dflags_i[p];
      end
    end
    if (csr_wr_gprsat) begin
      for (int unsigned r = 1; r < NUM_GPR; r++) begin
        dflag_d[r].v = csr_wr_i.wdata[r];
      end
    end
    if (ss_restore_i) begin
      for (int unsigned r = 1; r < NUM_GPR; r++) begin
        dflag_d[r] = '{z: ss_gpr_z_i[r], s: ss_gpr_s_i[r], v: ss_gpr_v_i[r]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 1; r < NUM_GPR; r++) begin
        dflag_q[r] <= '{z: 1'b1, s: 1'b0, v: 1'b0};
      end
    end else begin
      dflag_q <= dflag_d;
    end
  end

  // The constant flags of x0 and the per-register read
  localparam od_dflags_t X0Flags = '{z: 1'b1, s: 1'b0, v: 1'b0};

  function automatic od_dflags_t read_dflags(od_dflags_t [NUM_GPR-1:1] f, reg_idx_t idx);
    return (idx == '0) ? X0Flags : f[idx];
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      pr_dflags_o[s] = read_dflags(dflag_q, pr_idx_i[s]);
    end
  end

  // Saved context: the committed flags, x0's bits 0
  always_comb begin
    ss_sflags_o = sflag_q;
    ss_gpr_z_o  = '0;
    ss_gpr_s_o  = '0;
    ss_gpr_v_o  = '0;
    for (int unsigned r = 1; r < NUM_GPR; r++) begin
      ss_gpr_z_o[r] = dflag_q[r].z;
      ss_gpr_s_o[r] = dflag_q[r].s;
      ss_gpr_v_o[r] = dflag_q[r].v;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // CSR read (E1)
  // -----------------------------------------------------------------------------------------------
  word_t gprsat;

  always_comb begin
    gprsat = '0;
    for (int unsigned r = 1; r < NUM_GPR; r++) begin
      gprsat[r] = dflag_q[r].v;
    end
  end

  always_comb begin
    csr_rd_rsp_o = '0;
    unique case (csr_rd_req_i.addr)
      od_isa_pkg::CSR_ODFLAGS: begin
        csr_rd_rsp_o.hit   = 1'b1;
        csr_rd_rsp_o.rdata = {{(XLEN - OdflagsAccLsb - NUM_ACC) {1'b0}}, acc_v_i, sflag_q};
      end
      od_isa_pkg::CSR_ODGPRSAT: begin
        csr_rd_rsp_o.hit   = 1'b1;
        csr_rd_rsp_o.rdata = gprsat;
      end
      default: csr_rd_rsp_o = '0;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Predicate evaluator (E1)
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      logic [4:0] p;
      logic       cond;
      p    = pe_pred_i[s];
      cond = 1'b0;
      if (p[PredStatic]) begin
        cond = e1_sflags_i[p[2:0]];
      end else begin
        unique case (p[2:0])
          od_isa_pkg::DCOND_ALWAYS: cond = 1'b1;
          od_isa_pkg::DCOND_Z:      cond = pe_dflags_i[s].z;
          od_isa_pkg::DCOND_S:      cond = pe_dflags_i[s].s;
          od_isa_pkg::DCOND_V:      cond = pe_dflags_i[s].v;
          od_isa_pkg::DCOND_P:      cond = ~pe_dflags_i[s].z & ~pe_dflags_i[s].s;
          default:                  cond = 1'b0;
        endcase
      end
      // Reserved dynamic codes give false whatever the inversion bit.
      if (!p[PredStatic] && ((p[2:0] > od_isa_pkg::DCOND_P) || (p[3:0] == 4'b1000))) begin
        pe_true_o[s] = 1'b0;
      end else begin
        pe_true_o[s] = cond ^ p[PredInvert];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Flag-logic evaluator (E1)
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      logic f1;
      logic f2;
      f1 = e1_sflags_i[fl_fs1_i[s]];
      f2 = e1_sflags_i[fl_fs2_i[s]];
      unique case (fl_op_i[s])
        FLOG_AND:  fl_result_o[s] = f1 & f2;
        FLOG_OR:   fl_result_o[s] = f1 | f2;
        FLOG_XOR:  fl_result_o[s] = f1 ^ f2;
        FLOG_ANDN: fl_result_o[s] = f1 & ~f2;
        FLOG_ORN:  fl_result_o[s] = f1 | ~f2;
        FLOG_SET:  fl_result_o[s] = 1'b1;
        FLOG_CLR:  fl_result_o[s] = 1'b0;
        FLOG_MOV:  fl_result_o[s] = f1;
        default:   fl_result_o[s] = 1'b0;
      endcase
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // A CSR write is serializing: no compare or flag-logic result commits beside it.
  a_bf_csr_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_wr_flags |-> (sf_we_i == '0))
  else $error("od_branch_file: odflags write in the same cycle as a static flag write");
  a_bf_restore_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ss_restore_i |-> ((sf_we_i == '0) && (gpr_we_i == '0) && !csr_wr_i.we))
  else $error("od_branch_file: shadow-stack restore beside a flag write");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
