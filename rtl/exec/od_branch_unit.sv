// od_branch_unit: resolution of the slot-0 control-flow instruction in E1 (BEQ..BGEU, BRF, JAL,
// JALR) and the mispredict redirect.
// Function: computes the branch condition from the forwarded operands (BRF: the predicate
// outcome), the resolved next PC (taken: pc + offset, or (rs1 + offset) & ~1 for JALR; not
// taken: pc + length, or the loop start when fetch took a hardware-loop back edge after the
// instruction) and compares it with the predicted next PC (pred_target when pred_taken, else
// pc + length). Any difference is a mispredict.
// Resolution happens in the cycle the instruction leaves E1 (resolve_i), so a held instruction
// redirects once. bp_update_o is combinational in that cycle (fetch registers it); the redirect
// is registered here and reaches F1 in the next cycle: three bubbles between the branch and its
// correct successor in E1, always.
// Timing: the target (pc + offset, added from the D/E1 register) and the compares of the PCs run
// in parallel with the condition; only JALR has an add after the forwarding mux.
// Latency: redirect_o one cycle after resolution. Handshakes: none.
module od_branch_unit
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input  logic          clk_i,          // clock
    input  logic          rst_ni,         // asynchronous reset, active low
    // E1 slot-0 instruction (registered fields)
    input  logic          valid_i,        // E1 slot 0 holds a control-flow instruction
    input  logic          resolve_i,      // it leaves E1 this cycle and is not killed
    input  od_br_op_e     op_i,           // branch operation
    input  od_cf_kind_e   kind_i,         // kind for the predictor
    input  word_t         pc_i,           // instruction address
    input  logic          rvc_i,          // 16-bit instruction
    input  word_t         imm_i,          // JALR offset
    input  word_t         target_i,       // pc + offset (added in E1)
    input  word_t         seq_pc_i,       // pc + length (computed in D)
    input  logic          pred_taken_i,   // fetch predicted taken
    input  word_t         pred_target_i,  // predicted next PC when taken
    input  logic          loop_edge_i,    // fetch took a loop back edge after it
    // Operands after forwarding and the predicate outcome
    input  word_t         a_i,            // rs1
    input  word_t         b_i,            // rs2
    input  logic          cond_i,         // BRF: predicate holds
    // Resolution
    output word_t         next_pc_o,      // resolved next PC
    output logic          mispredict_o,   // valid_i and the prediction was wrong
    // To fetch
    output od_redirect_t  redirect_o,     // registered mispredict redirect
    output od_bp_update_t bp_update_o     // resolution, valid with resolve_i
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (Cfg.fq_lines != 32'd4) begin : g_check_cfg
    $error("od_branch_unit: unsupported configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Condition
  // -----------------------------------------------------------------------------------------------
  logic taken;
  logic eq;
  logic lt;
  logic ltu;

  assign eq  = (a_i == b_i);
  assign lt  = $signed(a_i) < $signed(b_i);
  assign ltu = a_i < b_i;

  always_comb begin : p_cond
    case (op_i)
      BR_BEQ:  taken = eq;
      BR_BNE:  taken = !eq;
      BR_BLT:  taken = lt;
      BR_BGE:  taken = !lt;
      BR_BLTU: taken = ltu;
      BR_BGEU: taken = !ltu;
      BR_BRF:  taken = cond_i;
      BR_JAL:  taken = 1'b1;
      BR_JALR: taken = 1'b1;
      default: taken = 1'b1;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Next PC and mispredict
  // -----------------------------------------------------------------------------------------------
  word_t jalr_target;
  word_t taken_pc;
  word_t fall_pc;
  word_t pred_next;
  logic  is_jalr;
  logic  eq_taken;
  logic  eq_fall;

  assign is_jalr      = (op_i == BR_JALR);
  assign jalr_target  = (a_i + imm_i) & ~32'd1;
  assign taken_pc     = is_jalr ? jalr_target : target_i;
  // falling through after a taken loop back edge continues at the loop start
  assign fall_pc      = (loop_edge_i && pred_taken_i) ? pred_target_i : seq_pc_i;
  assign pred_next    = pred_taken_i ? pred_target_i : seq_pc_i;
  // compares of registered PCs, in parallel with the condition
  assign eq_taken     = is_jalr ? (jalr_target == pred_next) : (target_i == pred_next);
  assign eq_fall      = (fall_pc == pred_next);

  assign next_pc_o    = taken ? taken_pc : fall_pc;
  assign mispredict_o = valid_i && (taken ? !eq_taken : !eq_fall);

  // -----------------------------------------------------------------------------------------------
  // Predictor update (combinational; fetch registers it)
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_bp_update
    bp_update_o.valid      = valid_i && resolve_i;
    bp_update_o.pc         = pc_i;
    bp_update_o.rvc        = rvc_i;
    bp_update_o.kind       = kind_i;
    bp_update_o.taken      = taken;
    bp_update_o.target     = taken_pc;
    bp_update_o.mispredict = mispredict_o;
  end

  // -----------------------------------------------------------------------------------------------
  // Registered redirect
  // -----------------------------------------------------------------------------------------------
  logic  redir_valid_q;
  word_t redir_pc_q;
  logic  redir_set;

  assign redir_set = resolve_i && mispredict_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_redir_valid
    if (!rst_ni) begin
      redir_valid_q <= 1'b0;
    end else begin
      redir_valid_q <= redir_set;
    end
  end

  // the PC register loads with every resolution (early enable); only the valid bit waits for the
  // mispredict
  always_ff @(posedge clk_i) begin : p_redir_pc
    if (valid_i && resolve_i) begin
      redir_pc_q <= next_pc_o;
    end
  end

  always_comb begin : p_redirect
    redirect_o.valid = redir_valid_q;
    redirect_o.pc    = redir_pc_q;
    redirect_o.cause = REDIR_MISPREDICT;
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_redirect_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redir_valid_q |-> (redir_pc_q[0] == 1'b0))
  else $error("od_branch_unit: redirect PC not halfword aligned");
  // the bundle after a mispredict is discarded, so two redirects never follow each other
  a_redirect_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redir_valid_q |=> !redir_valid_q)
  else $error("od_branch_unit: redirect in two consecutive cycles");
  a_op_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (kind_i != CF_NONE))
  else $error("od_branch_unit: control-flow instruction without a kind");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
