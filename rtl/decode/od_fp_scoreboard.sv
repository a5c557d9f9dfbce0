// od_fp_scoreboard: interlocks and forwarding selects of the FPR sources of the D bundle.
// Function: tracks the FPR writers in flight from registered state: FLW (slot 0, result at the
// end of E2, written at W) in E1, E2 and W; FPU instructions with an FPR destination (slot 1,
// written at the end of FW) in E1, E2 and W, and in FW from the FPU's registered fpr_we/fpr_waddr.
// Sources per bundle position: a (rs1), b (rs2, or the FSW store data) and c (rs3).
// d_stall_o: a source has an FLW in E1 (load-in-use) or an FPU writer in E1, E2 or W
// (define-in-use: FPU FPR results have the issue distance FPU_LAT_FPR = 4). Otherwise the select
// of the source, registered with the instruction into D/E1 (od_fp_sel_t), names the youngest
// writer: wl when an FLW is in E2 (its data is the W result register in the next cycle), opnd
// when an FLW is in W (FPR file write-through) or nobody writes it, ff when the writer is the FPU
// instruction in FW (the FPU's forwarding register in the next cycle). Stage order is age order,
// so the youngest writer is the one in the earliest stage.
// All decisions use registered state and the decoded source indices, so the stall is early and
// deterministic. FP instructions are never predicated; the kills only clear valid bits (an
// interrupt kill also those of a held E1).
// Index registers are datapath registers loaded with their stage; valid bits are reset.
// Latency: state valid in the cycle after the event. Handshakes: none.
module od_fp_scoreboard
  import od_pkg::*;
  import od_dec_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input  logic                           clk_i,        // clock
    input  logic                           rst_ni,       // asynchronous reset
    // D bundle, by position ([0] older)
    input  od_dec_t    [NUM_SLOT-1:0]      d_dec_i,      // decoded instructions
    output logic       [NUM_SLOT-1:0]      d_stall_o,    // an FPR source is not ready
    output od_fp_sel_t [NUM_SLOT-1:0][2:0] d_sel_o,      // select of a, b, c
    // Instructions entering E1 at the end of this cycle, by slot
    input  logic       [NUM_SLOT-1:0]      iss_valid_i,  // slot takes one (killed)
    input  od_dec_t    [NUM_SLOT-1:0]      iss_dec_i,    // its decoded record
    // E1 kills by slot, and the FPU's FW writer (registered in od_fpu)
    input  logic       [NUM_SLOT-1:0]      e1_kill_i,    // the E1 instruction is discarded
    input  logic                           fw_we_i,      // FW holds an FPR write
    input  reg_idx_t                       fw_idx_i,     // its FPR
    // Pipeline control
    input  logic                           e1_hold_i,    // E1 keeps its contents
    input  logic                           e2_hold_i,    // E2 keeps its contents
    input  logic                           w_hold_i,     // W keeps its contents
    input  logic                           flush_i       // E1, E2 and W discarded
);

  localparam int unsigned NumSrc = 3;  // a, b, c
  localparam int unsigned SrcA = 0;
  localparam int unsigned SrcB = 1;
  localparam int unsigned SrcC = 2;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (NUM_SLOT != 2) begin : g_check_slots
    $error("od_fp_scoreboard: built for two slots (FLW in slot 0, FPU in slot 1)");
  end
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_fp_scoreboard: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Writers in flight: L = FLW (slot 0), F = FPU FPR destination (slot 1)
  // -----------------------------------------------------------------------------------------------
  logic     e1l_v_q;
  logic     e2l_v_q;
  logic     wl_v_q;
  logic     e1f_v_q;
  logic     e2f_v_q;
  logic     wf_v_q;
  reg_idx_t e1l_q;
  reg_idx_t e2l_q;
  reg_idx_t wl_q;
  reg_idx_t e1f_q;
  reg_idx_t e2f_q;
  reg_idx_t wf_q;
  logic     iss_l;
  logic     iss_f;

  assign iss_l = iss_valid_i[0] && iss_dec_i[0].frd_we;
  assign iss_f = iss_valid_i[1] && iss_dec_i[1].frd_we;

  // valid bits follow od_core_ex (E1, E2) and od_core_wb (W) exactly
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_valid
    if (!rst_ni) begin
      e1l_v_q <= 1'b0;
      e1f_v_q <= 1'b0;
      e2l_v_q <= 1'b0;
      e2f_v_q <= 1'b0;
      wl_v_q  <= 1'b0;
      wf_v_q  <= 1'b0;
    end else begin
      if (flush_i) begin
        e1l_v_q <= 1'b0;
        e1f_v_q <= 1'b0;
      end else if (!e1_hold_i) begin
        e1l_v_q <= iss_l;
        e1f_v_q <= iss_f;
      end else begin
        // an interrupt kill empties a held E1
        e1l_v_q <= e1l_v_q && !e1_kill_i[0];
        e1f_v_q <= e1f_v_q && !e1_kill_i[1];
      end
      if (flush_i) begin
        e2l_v_q <= 1'b0;
        e2f_v_q <= 1'b0;
      end else if (!e2_hold_i) begin
        e2l_v_q <= e1l_v_q && !e1_hold_i && !e1_kill_i[0];
        e2f_v_q <= e1f_v_q && !e1_hold_i && !e1_kill_i[1];
      end
      if (!w_hold_i) begin
        wl_v_q <= e2l_v_q && !e2_hold_i && !flush_i;
        wf_v_q <= e2f_v_q && !e2_hold_i && !flush_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_idx
    if (!e1_hold_i) begin
      e1l_q <= iss_dec_i[0].frd;
      e1f_q <= iss_dec_i[1].frd;
    end
    if (!e2_hold_i && !e1_hold_i) begin
      e2l_q <= e1l_q;
      e2f_q <= e1f_q;
    end
    if (!w_hold_i && !e2_hold_i) begin
      wl_q <= e2l_q;
      wf_q <= e2f_q;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Source checks
  // -----------------------------------------------------------------------------------------------
  function automatic logic hit(logic en, reg_idx_t idx, logic v, reg_idx_t w);
    return en && v && (idx == w);
  endfunction

  logic     [NUM_SLOT-1:0][NumSrc-1:0] src_en;
  reg_idx_t [NUM_SLOT-1:0][NumSrc-1:0] src_idx;
  logic     [NUM_SLOT-1:0][NumSrc-1:0] src_stall;
  logic     [NUM_SLOT-1:0][NumSrc-1:0] src_e2l;
  logic     [NUM_SLOT-1:0][NumSrc-1:0] src_wl;
  logic     [NUM_SLOT-1:0][NumSrc-1:0] src_fw;

  always_comb begin : p_src
    for (int unsigned p = 0; p < NUM_SLOT; p++) begin
      src_en[p][SrcA]  = d_dec_i[p].fa_en;
      src_idx[p][SrcA] = d_dec_i[p].fa;
      src_en[p][SrcB]  = d_dec_i[p].fb_en;
      src_idx[p][SrcB] = d_dec_i[p].fb;
      src_en[p][SrcC]  = d_dec_i[p].fc_en;
      src_idx[p][SrcC] = d_dec_i[p].fc;
      for (int unsigned k = 0; k < NumSrc; k++) begin
        src_stall[p][k] = hit(src_en[p][k], src_idx[p][k], e1l_v_q, e1l_q) ||
            hit(src_en[p][k], src_idx[p][k], e1f_v_q, e1f_q) ||
            hit(src_en[p][k], src_idx[p][k], e2f_v_q, e2f_q) ||
            hit(src_en[p][k], src_idx[p][k], wf_v_q, wf_q);
        src_e2l[p][k] = hit(src_en[p][k], src_idx[p][k], e2l_v_q, e2l_q);
        src_wl[p][k] = hit(src_en[p][k], src_idx[p][k], wl_v_q, wl_q);
        src_fw[p][k] = hit(src_en[p][k], src_idx[p][k], fw_we_i, fw_idx_i);
      end
    end
  end

  // youngest writer first: FLW in E2, FLW in W (write-through), FPU in FW
  always_comb begin : p_select
    for (int unsigned p = 0; p < NUM_SLOT; p++) begin
      d_stall_o[p] = |src_stall[p];
      for (int unsigned k = 0; k < NumSrc; k++) begin
        d_sel_o[p][k].wl   = src_e2l[p][k];
        d_sel_o[p][k].ff   = !src_e2l[p][k] && !src_wl[p][k] && src_fw[p][k];
        d_sel_o[p][k].opnd = !src_e2l[p][k] && (src_wl[p][k] || !src_fw[p][k]);
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar p = 0; p < NUM_SLOT; p++) begin : g_assert
    for (genvar k = 0; k < NumSrc; k++) begin : g_src
      a_sel_onehot :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(d_sel_o[p][k]))
      else $error("od_fp_scoreboard: FPR forwarding select not one-hot");
    end
  end
  // FLW runs in slot 0 only, FPU FPR results come from slot 1 only
  a_writer_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(iss_valid_i[1] && iss_dec_i[1].frd_we && (iss_dec_i[1].unit != UNIT_FPU)) &&
    !(iss_valid_i[0] && iss_dec_i[0].frd_we && (iss_dec_i[0].unit != UNIT_LSU)))
  else $error("od_fp_scoreboard: FPR writer in the wrong slot");
  // issue never pairs two writers of one FPR
  a_e1_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (e1l_v_q && e1f_v_q) |-> (e1l_q != e1f_q))
  else $error("od_fp_scoreboard: two E1 writers of one FPR");
  // the FPU's FW writer is the FPU instruction that left W one cycle earlier
  a_fw_follows_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_we_i |-> $past(wf_v_q && !w_hold_i))
  else $error("od_fp_scoreboard: FW write without an FPU writer leaving W");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
