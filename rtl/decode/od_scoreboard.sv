// od_scoreboard: interlocks and forwarding selects for the two instructions of the D bundle.
// Function: one od_sb_track over the GPRs with three writer ports (slot 0 rd, slot 1 rd, slot 0
// rd_y of the dual load). Sources per bundle position: operand A, operand B and the predicate
// register of a dynamic predicate (its flags travel with its value, so it interlocks like a
// value). d_stall_o: a source has a late writer in E1 (load, MUL, ARRD: one interlock cycle).
// d_sel_*_o: one-hot forwarding select for the operand in the next cycle's E1, registered with
// the instruction: the E2 result register when the youngest writer is in E1 now (ALU class), the
// W result register when it is in E2 now, else the value captured in D (register file with the
// W write-through).
// Other register classes need no interlock: static flags and address registers have latency 1
// (compare and flag results are forwarded into E1 from E2 and W; pointer and AR writes are
// forwarded inside the LSU), and an instruction that reads a flag or AR written by the older
// one of its bundle does not pair (od_issue). Accumulator values need no interlock either: every
// MAC-class reader reads its accumulators in E2, where od_mac forwards the W result. The one
// accumulator interlock is the predicate: a dynamic predicate on acc[k] reads the flags in E1
// from od_mac's predicate port, which shows W and committed values only, so the instruction waits
// one cycle while E1 holds a writer of acc[k] (registered E1 write mask, any predicate outcome).
// The extracts and accumulator reads to a GPR are late writers of the GPR tracker.
// Latency: combinational from the bundle and registered state. Handshakes: none.
module od_scoreboard
  import od_pkg::*;
  import od_dec_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input  logic                       clk_i,        // clock
    input  logic                       rst_ni,       // asynchronous reset
    // D bundle, by position ([0] older)
    input  od_dec_t     [NUM_SLOT-1:0] d_dec_i,      // decoded instructions
    output logic        [NUM_SLOT-1:0] d_stall_o,    // source not ready
    output od_fwd_sel_t [NUM_SLOT-1:0] d_sel_a_o,    // operand A select
    output od_fwd_sel_t [NUM_SLOT-1:0] d_sel_b_o,    // operand B select
    // Instructions entering E1 at the end of this cycle, by slot
    input  logic        [NUM_SLOT-1:0] iss_valid_i,  // slot takes one (killed)
    input  od_dec_t     [NUM_SLOT-1:0] iss_dec_i,    // its decoded record
    // E1 outcome, by slot (late)
    input  logic        [NUM_SLOT-1:0] e1_wr_ok_i,   // the E1 instruction writes
    input  logic        [NUM_SLOT-1:0] e1_kill_i,    // the E1 instruction is discarded
    // Pipeline control
    input  logic                       e1_hold_i,    // E1 keeps its contents
    input  logic                       e2_hold_i,    // E2 keeps its contents
    input  logic                       flush_i       // E1 and E2 discarded
);

  localparam int unsigned NumWr = 3;  // slot 0 rd, slot 1 rd, slot 0 rd_y
  localparam int unsigned NumSrc = 3 * NUM_SLOT;  // per position: A, B, predicate register
  localparam int unsigned WrS0 = 0;
  localparam int unsigned WrS1 = 1;
  localparam int unsigned WrY = 2;
  localparam int unsigned AccIdxW = $clog2(NUM_ACC);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (NUM_SLOT != 2) begin : g_check_slots
    $error("od_scoreboard: built for two slots");
  end
  if (NUM_ACC != 4) begin : g_check_acc
    $error("od_scoreboard: built for four accumulators (predicate register bits [1:0])");
  end

  // -----------------------------------------------------------------------------------------------
  // GPR tracker
  // -----------------------------------------------------------------------------------------------
  logic     [NumSrc-1:0]            src_en;
  reg_idx_t [NumSrc-1:0]            src_idx;
  logic     [NumSrc-1:0]            src_late;
  logic     [NumSrc-1:0][NumWr-1:0] src_e1_hit;
  logic     [NumSrc-1:0][NumWr-1:0] src_e2_hit;
  logic     [ NumWr-1:0]            iss_we;
  reg_idx_t [ NumWr-1:0]            iss_idx;
  logic     [ NumWr-1:0]            iss_late;
  logic     [ NumWr-1:0]            wr_ok;
  logic     [ NumWr-1:0]            wr_kill;

  always_comb begin : p_sources
    for (int unsigned p = 0; p < NUM_SLOT; p++) begin
      src_en[3*p]    = d_dec_i[p].ra_en;
      src_idx[3*p]   = d_dec_i[p].ra;
      src_en[3*p+1]  = d_dec_i[p].rb_en;
      src_idx[3*p+1] = d_dec_i[p].rb;
      src_en[3*p+2]  = d_dec_i[p].pred_dyn && !d_dec_i[p].pred_acc;
      src_idx[3*p+2] = d_dec_i[p].pred_reg;
    end
  end

  always_comb begin : p_writers
    iss_we[WrS0]   = iss_valid_i[0] && iss_dec_i[0].rd_we;
    iss_idx[WrS0]  = iss_dec_i[0].rd;
    iss_late[WrS0] = iss_dec_i[0].late;
    iss_we[WrS1]   = iss_valid_i[1] && iss_dec_i[1].rd_we;
    iss_idx[WrS1]  = iss_dec_i[1].rd;
    iss_late[WrS1] = iss_dec_i[1].late;
    iss_we[WrY]    = iss_valid_i[0] && iss_dec_i[0].rd2_we;
    iss_idx[WrY]   = iss_dec_i[0].rd2;
    iss_late[WrY]  = iss_dec_i[0].late;
    wr_ok[WrS0]    = e1_wr_ok_i[0];
    wr_ok[WrS1]    = e1_wr_ok_i[1];
    wr_ok[WrY]     = e1_wr_ok_i[0];
    wr_kill[WrS0]  = e1_kill_i[0];
    wr_kill[WrS1]  = e1_kill_i[1];
    wr_kill[WrY]   = e1_kill_i[0];
  end

  od_sb_track #(
      .Cfg    (Cfg),
      .NumRegs(NUM_GPR),
      .NumWr  (NumWr),
      .NumSrc (NumSrc),
      .Reg0Nil(1'b1)
  ) u_gpr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .src_en_i  (src_en),
      .src_idx_i (src_idx),
      .late_o    (src_late),
      .e1_hit_o  (src_e1_hit),
      .e2_hit_o  (src_e2_hit),
      .iss_we_i  (iss_we),
      .iss_idx_i (iss_idx),
      .iss_late_i(iss_late),
      .e1_wr_ok_i(wr_ok),
      .e1_kill_i (wr_kill),
      .e1_hold_i (e1_hold_i),
      .e2_hold_i (e2_hold_i),
      .flush_i   (flush_i)
  );

  // -----------------------------------------------------------------------------------------------
  // Accumulator predicate interlock: accumulators written by the instructions in E1. Control
  // state (reset); it follows E1 like the GPR port valid bits and ignores the E1 predicate, so
  // the stall depends on registered state only.
  // -----------------------------------------------------------------------------------------------
  logic [ NUM_ACC-1:0] e1_acc_wr_q;
  logic [ NUM_ACC-1:0] iss_acc_wr;
  logic [NUM_SLOT-1:0] acc_pr_stall;

  always_comb begin : p_acc_iss
    iss_acc_wr = '0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if (iss_valid_i[s]) begin
        iss_acc_wr = iss_acc_wr | iss_dec_i[s].acc_wr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_acc_wr
    if (!rst_ni) begin
      e1_acc_wr_q <= '0;
    end else if (flush_i) begin
      e1_acc_wr_q <= '0;
    end else if (!e1_hold_i) begin
      e1_acc_wr_q <= iss_acc_wr;
    end else if (e1_kill_i[1]) begin
      // an interrupt kill empties a held E1 (accumulator writers run in slot 1)
      e1_acc_wr_q <= '0;
    end
  end

  always_comb begin : p_acc_pr
    for (int unsigned p = 0; p < NUM_SLOT; p++) begin
      acc_pr_stall[p] = d_dec_i[p].pred_dyn && d_dec_i[p].pred_acc &&
                        e1_acc_wr_q[d_dec_i[p].pred_reg[AccIdxW-1:0]];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Interlock and forwarding selects
  // -----------------------------------------------------------------------------------------------
  // The youngest writer wins: an E1 writer (its result is in E2 next cycle) hides an E2 writer.
  // A late E1 writer stalls the consumer, so its E1 hit never reaches a select that is used.
  function automatic od_fwd_sel_t fwd_sel(logic [NumWr-1:0] e1_hit, logic [NumWr-1:0] e2_hit);
    od_fwd_sel_t s;
    logic        any_e1;
    any_e1 = |e1_hit;
    s.e2s0 = e1_hit[WrS0];
    s.e2s1 = e1_hit[WrS1];
    s.ws0  = !any_e1 && e2_hit[WrS0];
    s.ws1  = !any_e1 && e2_hit[WrS1];
    s.wy   = !any_e1 && e2_hit[WrY];
    s.opnd = !(s.e2s0 || s.e2s1 || s.ws0 || s.ws1 || s.wy);
    return s;
  endfunction

  always_comb begin : p_select
    for (int unsigned p = 0; p < NUM_SLOT; p++) begin
      d_stall_o[p] = src_late[3*p] || src_late[3*p+1] || src_late[3*p+2] || acc_pr_stall[p];
      d_sel_a_o[p] = fwd_sel(src_e1_hit[3*p], src_e2_hit[3*p]);
      d_sel_b_o[p] = fwd_sel(src_e1_hit[3*p+1], src_e2_hit[3*p+1]);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar p = 0; p < NUM_SLOT; p++) begin : g_assert
    a_sel_a_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(d_sel_a_o[p]))
    else $error("od_scoreboard: operand A select not one-hot");
    a_sel_b_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(d_sel_b_o[p]))
    else $error("od_scoreboard: operand B select not one-hot");
    // the second write port only carries late results (dual load), which always interlock
    a_y_late :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(src_e1_hit[3*p][WrY] && !src_late[3*p]))
    else $error("od_scoreboard: E1 hit on the second write port without interlock");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
