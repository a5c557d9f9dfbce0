// od_div: iterative divider for DIV, DIVU, REM and REMU (slot 1, in E1).
// Function: radix-2 restoring division of the operand magnitudes, one quotient bit per cycle,
// then sign fix-up. RV32M results: divide by zero gives quotient all ones and remainder equal to
// the dividend; -2^31 / -1 gives -2^31, remainder 0. Both fall out of the magnitude algorithm.
// Latency: od_pkg::DIV_CYCLES = 34 cycles in E1, independent of the operands. Cycle 1 is the
// accepted start (start_i while idle): operand magnitudes and signs are registered. Cycles 2 to
// 33 iterate. From cycle 34 done_o is set and result_o holds the fixed-up result until the
// instruction leaves E1 (e1_adv_i). The sequence is od_iter_ctrl's.
// Handshakes: start_i is a level ("E1 holds a divide"), sampled only while idle. cancel_i
// (kill_e1) returns the divider to idle at the end of any cycle and has priority over start_i;
// a start in the next cycle is accepted. busy_o and done_o are registered, so od_core's E1 hold
// (divide in E1 and not done_o) is registered-state based.
module od_div
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    input  logic       clk_i,     // clock
    input  logic       rst_ni,    // asynchronous reset, active low
    // E1 operation (slot 1, operands after forwarding)
    input  logic       start_i,   // E1 holds a divide; sampled while idle
    input  od_div_op_e op_i,      // operation, sampled with an accepted start
    input  word_t      a_i,       // dividend
    input  word_t      b_i,       // divisor
    // Pipeline control
    input  logic       e1_adv_i,  // E1 moves to E2: the finished divide leaves
    input  logic       cancel_i,  // kill_e1: abandon the divide
    // Status and result
    output logic       busy_o,    // a divide is accepted and has not left (cycle 2 onward)
    output logic       done_o,    // result_o is final (cycle DIV_CYCLES onward)
    output word_t      result_o   // quotient or remainder
);

  // -----------------------------------------------------------------------------------------------
  // Parameters and checks: one capture cycle, one iteration per quotient bit, one fix-up cycle
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned Iters = XLEN;

  if (DIV_CYCLES != Iters + 2) begin : g_check_cycles
    $error("od_div: DIV_CYCLES must be XLEN + 2 (capture, XLEN iterations, fix-up)");
  end
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_div: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Sequencer (od_iter_ctrl): capture, XLEN iterations, then done until E1 advances
  // -----------------------------------------------------------------------------------------------
  logic accept;  // start accepted this cycle (cycle 1)
  logic run;  // iteration cycle (cycles 2 to 33)
  // The divider has no set-up cycle, and the last-iteration mark is not needed (DONE follows)
  /* verilator lint_off UNUSEDSIGNAL */
  logic idle_unused;
  logic setup_unused;
  logic last_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  od_iter_ctrl #(
      .Iters(Iters),
      .Setup(0)
  ) u_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (start_i),
      .cancel_i(cancel_i),
      .leave_i (e1_adv_i),
      .idle_o  (idle_unused),
      .accept_o(accept),
      .setup_o (setup_unused),
      .run_o   (run),
      .last_o  (last_unused),
      .busy_o  (busy_o),
      .done_o  (done_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Operand capture (cycle 1): magnitudes for the signed operations, result signs. A zero
  // divisor keeps the quotient positive (all ones); the remainder takes the dividend's sign.
  // -----------------------------------------------------------------------------------------------
  logic  op_signed;
  logic  op_rem;
  word_t a_mag;
  word_t b_mag;
  logic  neg_quot;
  logic  neg_rem;

  assign op_signed = (op_i == DIV_DIV) | (op_i == DIV_REM);
  assign op_rem    = (op_i == DIV_REM) | (op_i == DIV_REMU);
  assign a_mag     = (op_signed & a_i[XLEN-1]) ? (~a_i + 1'b1) : a_i;
  assign b_mag     = (op_signed & b_i[XLEN-1]) ? (~b_i + 1'b1) : b_i;
  assign neg_quot  = op_signed & (a_i[XLEN-1] ^ b_i[XLEN-1]) & (b_i != '0);
  assign neg_rem   = op_signed & a_i[XLEN-1];

  // -----------------------------------------------------------------------------------------------
  // Iteration: shift the next dividend bit into the partial remainder, subtract the divisor when
  // it fits. The partial remainder stays below the divisor, so the 33-bit difference is exact
  // and its sign bit is the borrow.
  // -----------------------------------------------------------------------------------------------
  word_t          divisor_q;  // |b|
  word_t          rem_q;  // partial remainder
  word_t          quo_q;  // dividend bits not yet used, quotient bits shifted in from bit 0
  logic           rem_sel_q;  // result is the remainder
  logic           neg_quot_q;
  logic           neg_rem_q;
  logic  [XLEN:0] shifted;
  logic  [XLEN:0] diff;
  logic           fits;
  word_t          rem_next;
  word_t          quo_next;

  assign shifted  = {rem_q, quo_q[XLEN-1]};
  assign diff     = shifted - {1'b0, divisor_q};
  assign fits     = ~diff[XLEN];
  assign rem_next = fits ? diff[XLEN-1:0] : shifted[XLEN-1:0];
  assign quo_next = {quo_q[XLEN-2:0], fits};

  always_ff @(posedge clk_i) begin
    if (accept) begin
      divisor_q  <= b_mag;
      rem_q      <= '0;
      quo_q      <= a_mag;
      rem_sel_q  <= op_rem;
      neg_quot_q <= neg_quot;
      neg_rem_q  <= neg_rem;
    end else if (run) begin
      rem_q <= rem_next;
      quo_q <= quo_next;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Sign fix-up (cycle 34 onward): conditional negation of the selected value
  // -----------------------------------------------------------------------------------------------
  word_t sel;
  logic  sel_neg;

  assign sel      = rem_sel_q ? rem_q : quo_q;
  assign sel_neg  = rem_sel_q ? neg_rem_q : neg_quot_q;
  assign result_o = sel_neg ? (~sel + 1'b1) : sel;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The sequencer asserts the E1 hold, the fixed latency and the cancel (od_iter_ctrl).
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_div_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !$isunknown(result_o))
  else $error("od_div: unknown result of a finished divide");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
