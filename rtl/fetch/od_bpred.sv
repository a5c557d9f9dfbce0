// od_bpred: branch predictor of the fetch unit: BTB (od_btb), bimodal table (od_bht),
// return stack (od_ras) and indirect target table with path history (od_itt).
// Function: looks up the F1 address in every structure, registers the results into F2 when F1
// fires, and in F2 decides from registered state only: the line is taken when the BTB hits with
// a jump, call or return, or with a conditional branch whose counter (static mode: backward bit)
// says taken. The target is the return-stack top for a return with a non-empty stack, else the
// table target for an indirect jump or return (not in static mode) when valid, else the BTB
// target. A used prediction (take_i) pushes or pops
// the speculative stack and steps the speculative history. The E1 resolution is registered and
// applied to the BTB, the bimodal table, the resolved history and the table the next cycle;
// the resolved stack takes it at once.
// Latency: F1 lookup to F2 decision one cycle; update one cycle after bp_update_i.
// Handshakes: none. restore_i (any redirect or refetch) repairs the stack and the history.
module od_bpred #(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input  logic                         clk_i,          // core clock
    input  logic                         rst_ni,         // asynchronous reset, active low
    // F1 lookup
    input  logic                  [31:1] lookup_pc_i,    // F1 fetch address
    input  logic                         lookup_fire_i,  // F1 fires: load the F2 registers
    input  logic                         lookup_en_i,    // the F1 line may predict
    // F2 line and decision
    input  logic                         f2_valid_i,     // F2 holds a line
    input  logic                         f2_live_i,      // ... and it is kept
    input  od_pkg::line_addr_t           f2_line_i,      // its line address
    input  logic                         take_i,         // the F2 prediction is used
    input  logic                         static_pred_i,  // odcfg[0]: static prediction mode
    output logic                         taken_o,        // the F2 line is predicted taken
    output logic                  [ 1:0] pos_o,          // at this halfword (last parcel)
    output logic                  [31:1] target_o,       // predicted target
    // Repair
    input  logic                         restore_i,      // redirect or refetch this cycle
    // Update
    input  od_pkg::od_bp_update_t        bp_update_i,    // E1 resolution
    input  logic                         refetch_inv_i,  // an inconsistent BTB prediction
    input  od_pkg::line_addr_t           refetch_line_i  // its line
);

  import od_pkg::*;

  localparam int unsigned BhtRowW = $clog2(Cfg.bht_entries / 4);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_bpred: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // F1 lookup
  // -----------------------------------------------------------------------------------------------
  logic                    btb_hit;
  logic        [ 1:0]      btb_pos;
  od_cf_kind_e             btb_kind;
  logic        [31:1]      btb_target;
  logic                    btb_bwd;
  logic        [ 3:0][1:0] bht_ctr;
  logic                    itt_valid;
  logic        [31:1]      itt_target;

  // Registered update (below)
  logic                    bp_valid_q;
  logic        [31:1]      bp_pc_q;
  logic                    bp_rvc_q;
  od_cf_kind_e             bp_kind_q;
  logic                    bp_taken_q;
  logic        [31:1]      bp_target_q;
  logic                    bp_mispredict_q;
  logic        [31:1]      upd_lp_hw;  // halfword address of the last parcel
  line_addr_t              upd_line;
  logic        [ 1:0]      upd_pos;
  logic                    upd_bwd;
  logic                    btb_wr;
  logic                    btb_inv;
  line_addr_t              btb_inv_line;
  logic                    bht_upd;
  logic                    res_step;
  logic                    itt_wr;

  // F2 decision (below)
  logic                    ras_valid;
  logic        [31:1]      ras_top;
  logic                    spec_step;

  od_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lookup_pc_i (lookup_pc_i),
      .hit_o       (btb_hit),
      .hit_pos_o   (btb_pos),
      .hit_kind_o  (btb_kind),
      .hit_target_o(btb_target),
      .hit_bwd_o   (btb_bwd),
      .wr_valid_i  (btb_wr),
      .wr_line_i   (upd_line),
      .wr_pos_i    (upd_pos),
      .wr_kind_i   (bp_kind_q),
      .wr_target_i (bp_target_q),
      .wr_bwd_i    (upd_bwd),
      .inv_valid_i (btb_inv),
      .inv_line_i  (btb_inv_line)
  );

  od_bht #(
      .Cfg(Cfg)
  ) u_bht (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lookup_row_i(lookup_pc_i[BhtRowW+2:3]),
      .lookup_ctr_o(bht_ctr),
      .upd_valid_i (bht_upd),
      .upd_idx_i   (upd_lp_hw[BhtRowW+2:1]),
      .upd_taken_i (bp_taken_q)
  );

  od_itt #(
      .Cfg(Cfg)
  ) u_itt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_line_i  (lookup_pc_i[31:3]),
      .lookup_valid_o (itt_valid),
      .lookup_target_o(itt_target),
      .spec_step_i    (spec_step),
      .spec_lp_i      ({f2_line_i[11:3], pos_o}),
      .spec_target_i  (target_o[12:1]),
      .res_step_i     (res_step),
      .res_lp_i       (upd_lp_hw),
      .res_target_i   (bp_target_q),
      .res_write_i    (itt_wr),
      .restore_i      (restore_i)
  );

  // -----------------------------------------------------------------------------------------------
  // F2 registers (loaded when F1 fires; a line that may not predict registers no hit)
  // -----------------------------------------------------------------------------------------------
  logic                    f2_hit_q;
  logic        [ 1:0]      f2_pos_q;
  od_cf_kind_e             f2_kind_q;
  logic        [31:1]      f2_btb_target_q;
  logic                    f2_bwd_q;
  logic        [ 3:0][1:0] f2_ctr_q;
  logic                    f2_itt_valid_q;
  logic        [31:1]      f2_itt_target_q;

  always_ff @(posedge clk_i) begin
    if (lookup_fire_i) begin
      f2_hit_q        <= btb_hit && lookup_en_i;
      f2_pos_q        <= btb_pos;
      f2_kind_q       <= btb_kind;
      f2_btb_target_q <= btb_target;
      f2_bwd_q        <= btb_bwd;
      f2_ctr_q        <= bht_ctr;
      f2_itt_valid_q  <= itt_valid;
      f2_itt_target_q <= itt_target;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // F2 taken decision (registered inputs only)
  // -----------------------------------------------------------------------------------------------
  logic        cond_taken;  // the conditional branch's counter, or its backward bit (static)
  logic        use_itt;  // the target comes from the indirect target table
  od_cf_kind_e f2_kind;  // kind of the predicted transfer

  assign cond_taken = static_pred_i ? f2_bwd_q : f2_ctr_q[f2_pos_q][1];
  assign taken_o = f2_valid_i && f2_hit_q && ((f2_kind_q != CF_BRANCH) || cond_taken);
  assign pos_o = f2_pos_q;
  assign f2_kind = f2_kind_q;
  assign use_itt = !static_pred_i && f2_itt_valid_q &&
                   ((f2_kind == CF_JALR) || (f2_kind == CF_RET));

  always_comb begin
    if ((f2_kind == CF_RET) && ras_valid) begin
      target_o = ras_top;
    end else if (use_itt) begin
      target_o = f2_itt_target_q;
    end else begin
      target_o = f2_btb_target_q;
    end
  end

  assign spec_step = f2_live_i && take_i;

  od_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .spec_push_i     (spec_step && (f2_kind == CF_CALL)),
      .spec_pop_i      (spec_step && (f2_kind == CF_RET)),
      .spec_push_addr_i({f2_line_i, pos_o} + 31'd1),
      .spec_valid_o    (ras_valid),
      .spec_top_o      (ras_top),
      .res_push_i      (bp_update_i.valid && (bp_update_i.kind == CF_CALL)),
      .res_pop_i       (bp_update_i.valid && (bp_update_i.kind == CF_RET)),
      .res_push_addr_i (bp_update_i.pc[31:1] + (bp_update_i.rvc ? 31'd1 : 31'd2)),
      .restore_i       (restore_i)
  );

  // -----------------------------------------------------------------------------------------------
  // Update. The BTB, the bimodal table, the resolved history and the table take the registered
  // E1 resolution. The resolved return stack takes it unregistered (valid and kind come from E1
  // pipeline registers), so a restore sees the update whether it arrives in the cycle before the
  // redirect or with it; the branch unit's update comes in the cycle before its redirect, so the
  // resolved history restored in the redirect cycle includes the mispredicted transfer.
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp_valid_q <= 1'b0;
    end else begin
      bp_valid_q <= bp_update_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bp_update_i.valid) begin
      bp_pc_q         <= bp_update_i.pc[31:1];
      bp_rvc_q        <= bp_update_i.rvc;
      bp_kind_q       <= bp_update_i.kind;
      bp_taken_q      <= bp_update_i.taken;
      bp_target_q     <= bp_update_i.target[31:1];
      bp_mispredict_q <= bp_update_i.mispredict;
    end
  end

  logic bp_inv;  // a non-control-flow instruction was predicted taken

  assign upd_lp_hw    = bp_pc_q + (bp_rvc_q ? 31'd0 : 31'd1);
  assign upd_line     = upd_lp_hw[31:3];
  assign upd_pos      = upd_lp_hw[2:1];
  assign upd_bwd      = (bp_target_q < bp_pc_q);
  assign res_step     = bp_valid_q && bp_taken_q && (bp_kind_q != CF_NONE);
  assign btb_wr       = res_step;
  assign itt_wr       = res_step && ((bp_kind_q == CF_JALR) || (bp_kind_q == CF_RET));
  assign bp_inv       = bp_valid_q && (bp_kind_q == CF_NONE) && bp_mispredict_q;
  assign btb_inv      = bp_inv || refetch_inv_i;
  assign btb_inv_line = bp_inv ? upd_line : refetch_line_i;
  assign bht_upd      = bp_valid_q && (bp_kind_q == CF_BRANCH);

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_taken_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> taken_o)
  else $error("od_bpred: a prediction used without a taken decision");

  a_target_aligned_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_o |-> (f2_kind != CF_NONE))
  else $error("od_bpred: taken decision without a control-flow kind");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
