// od_sb_track: per-register scoreboard state of one register class (GPRs now; the FPRs use a
// further instance when the FPU lands; accumulators need only od_scoreboard's predicate rule).
// Function: holds, as registered one-hot masks over the NumRegs registers, which registers the
// instructions in E1 and in E2 write, per writer port, and which E1 writers produce their result
// only at the end of E2 (late: loads, MUL, ARRD, MAC extracts). For each source of the D bundle
// it returns late_o (a late E1 writer: the source is not ready for the next E1, one interlock
// cycle), and the E1 and E2 writer hits that od_scoreboard turns into forwarding selects.
// All outputs are an AND-OR of the registered masks with the decoded source index; the E1 hits
// are gated with e1_wr_ok_i (predicate outcome of the E1 writer, late in the cycle), which only
// feeds the forwarding-select registers; kills of E1 (e1_kill_i, flush_i) only clear port valid
// bits, because a killed E1 also discards the bundle in D. late_o does not depend on the
// predicate, so the stall decision comes from registered state only.
// Update at the clock edge: E1 takes the issued writes (or keeps them while E1 is held, or
// empties); E2 takes the E1 writes that happen (e1_wr_ok_i, not e1_kill_i) when E1 advances;
// flush_i empties.
// Masks are datapath registers loaded with their stage; per-port valid bits are reset.
// Latency: masks are valid in the cycle after the event. Handshakes: none.
module od_sb_track #(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter int unsigned NumRegs = 32,  // registers of the class
    parameter int unsigned NumWr = 3,  // writer ports (slot 0, slot 1, second write)
    parameter int unsigned NumSrc = 6,  // sources checked in D
    parameter bit Reg0Nil = 1'b1,  // register 0 is constant (x0): never tracked
    localparam int unsigned IdxW = $clog2(NumRegs)
) (
    // Clock and reset
    input  logic                         clk_i,       // clock
    input  logic                         rst_ni,      // asynchronous reset, active low
    // Sources of the D bundle
    input  logic [NumSrc-1:0]            src_en_i,    // the source is read
    input  logic [NumSrc-1:0][ IdxW-1:0] src_idx_i,   // its register
    output logic [NumSrc-1:0]            late_o,      // a late writer is in E1
    output logic [NumSrc-1:0][NumWr-1:0] e1_hit_o,    // E1 writer port that will write it
    output logic [NumSrc-1:0][NumWr-1:0] e2_hit_o,    // E2 writer port that writes it
    // Writes of the instructions entering E1 at the end of this cycle
    input  logic [ NumWr-1:0]            iss_we_i,    // the port writes (already killed)
    input  logic [ NumWr-1:0][ IdxW-1:0] iss_idx_i,   // its register
    input  logic [ NumWr-1:0]            iss_late_i,  // its result is known in E2 only
    // E1 writer outcome (late): the E1 instruction of the port writes its registers
    input  logic [ NumWr-1:0]            e1_wr_ok_i,  // valid and the predicate holds
    input  logic [ NumWr-1:0]            e1_kill_i,   // the E1 instruction of the port is discarded
    // Pipeline control
    input  logic                         e1_hold_i,   // E1 keeps its instructions
    input  logic                         e2_hold_i,   // E2 keeps its instructions
    input  logic                         flush_i      // E1 and E2 are discarded
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if ((NumRegs < 2) || ((NumRegs & (NumRegs - 1)) != 0)) begin : g_check_regs
    $error("od_sb_track: NumRegs must be a power of two of at least 2");
  end
  if ((NumWr < 1) || (NumSrc < 1)) begin : g_check_ports
    $error("od_sb_track: at least one writer port and one source");
  end
  if (Cfg.fq_lines != 32'd4) begin : g_check_cfg
    $error("od_sb_track: unsupported configuration");
  end

  typedef logic [NumRegs-1:0] mask_t;

  function automatic mask_t onehot(logic [IdxW-1:0] idx, logic en);
    mask_t m;
    m = '0;
    if (en && !(Reg0Nil && (idx == '0))) begin
      m[idx] = 1'b1;
    end
    return m;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Registered per-register state. The one-hot masks are loaded whenever their stage loads; the
  // per-port valid bits carry the kills and the predicate outcome, so the late E1 signals drive
  // a handful of flops instead of every mask bit.
  // -----------------------------------------------------------------------------------------------
  mask_t [NumWr-1:0] e1_wr_q;  // E1 writer port p writes register r (when e1_v_q[p])
  logic  [NumWr-1:0] e1_v_q;  // E1 writer port p is live
  logic  [NumWr-1:0] e1_late_q;  // E1 writer port p produces its result in E2
  mask_t [NumWr-1:0] e2_wr_q;  // E2 writer port p writes register r (when e2_v_q[p])
  logic  [NumWr-1:0] e2_v_q;  // E2 writer port p is live

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_valid
    if (!rst_ni) begin
      e1_v_q    <= '0;
      e1_late_q <= '0;
      e2_v_q    <= '0;
    end else begin
      if (flush_i) begin
        e1_v_q <= '0;
      end else if (!e1_hold_i) begin
        e1_v_q    <= iss_we_i;
        e1_late_q <= iss_late_i;
      end else begin
        // an interrupt kill empties a held E1
        e1_v_q <= e1_v_q & ~e1_kill_i;
      end
      if (flush_i) begin
        e2_v_q <= '0;
      end else if (!e2_hold_i) begin
        // a held E1 sends a bubble; an advancing E1 sends the writes that happen
        e2_v_q <= e1_hold_i ? '0 : (e1_v_q & e1_wr_ok_i & ~e1_kill_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_masks
    for (int unsigned p = 0; p < NumWr; p++) begin
      if (!e1_hold_i) begin
        e1_wr_q[p] <= onehot(iss_idx_i[p], 1'b1);
      end
      if (!e2_hold_i && !e1_hold_i) begin
        e2_wr_q[p] <= e1_wr_q[p];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Source checks
  // -----------------------------------------------------------------------------------------------
  mask_t [NumSrc-1:0]            src_mask;
  logic  [NumSrc-1:0][NumWr-1:0] e1_match;

  always_comb begin : p_src
    for (int unsigned s = 0; s < NumSrc; s++) begin
      src_mask[s] = onehot(src_idx_i[s], src_en_i[s]);
      late_o[s]   = 1'b0;
      for (int unsigned p = 0; p < NumWr; p++) begin
        e1_match[s][p] = (|(src_mask[s] & e1_wr_q[p])) && e1_v_q[p];
        late_o[s]      = late_o[s] || (e1_match[s][p] && e1_late_q[p]);
        e1_hit_o[s][p] = e1_match[s][p] && e1_wr_ok_i[p];
        e2_hit_o[s][p] = (|(src_mask[s] & e2_wr_q[p])) && e2_v_q[p];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // writer ports of one stage never write the same register (issue does not pair such writers)
  for (genvar p = 0; p < NumWr; p++) begin : g_assert_p
    for (genvar q = p + 1; q < NumWr; q++) begin : g_assert_q
      a_e1_disjoint :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (e1_v_q[p] && e1_v_q[q]) |-> ((e1_wr_q[p] & e1_wr_q[q]) == '0))
      else $error("od_sb_track: two E1 writers of one register");
      a_e2_disjoint :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (e2_v_q[p] && e2_v_q[q]) |-> ((e2_wr_q[p] & e2_wr_q[q]) == '0))
      else $error("od_sb_track: two E2 writers of one register");
    end
    if (Reg0Nil) begin : g_assert_reg0
      a_reg0 :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(e1_v_q[p] && e1_wr_q[p][0]) && !(e2_v_q[p] && e2_wr_q[p][0]))
      else $error("od_sb_track: register 0 tracked");
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
