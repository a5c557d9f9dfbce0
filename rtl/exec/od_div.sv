// od_div: iterative divider for DIV, DIVU, REM and REMU (slot 1, in E1).
// Function: radix-2 restoring division of the operand magnitudes, one quotient bit per cycle,
// then sign fix-up. RV32M results: divide by zero gives quotient all ones and remainder equal to
// the dividend; -2^31 / -1 gives -2^31, remainder 0. Both fall out of the magnitude algorithm.
// Latency: od_pkg::DIV_CYCLES = 34 cycles in E1, independent of the operands. Cycle 1 is the
// accepted start (start_i while idle): operand magnitudes and signs are registered. Cycles 2 to
// 33 iterate. From cycle 34 done_o is set and result_o holds the fixed-up result until the
// instruction leaves E1 (e1_adv_i).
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
  localparam int unsigned CntW = $clog2(Iters);

  if (DIV_CYCLES != Iters + 2) begin : g_check_cycles
    $error("od_div: DIV_CYCLES must be XLEN + 2 (capture, XLEN iterations, fix-up)");
  end
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_div: illegal configuration");
  end

  typedef enum logic [1:0] {
    DIV_IDLE = 2'd0,  // no divide accepted
    DIV_RUN  = 2'd1,  // iterating
    DIV_DONE = 2'd2   // result final, waiting for the instruction to leave E1
  } div_state_e;

  // -----------------------------------------------------------------------------------------------
  // Control state
  // -----------------------------------------------------------------------------------------------
  div_state_e            state_q;
  div_state_e            state_d;
  logic       [CntW-1:0] cnt_q;  // iteration index
  logic       [CntW-1:0] cnt_d;
  logic                  accept;  // start accepted this cycle (cycle 1)
  logic                  last_iter;  // the iteration of this cycle produces the last quotient bit

  assign accept    = (state_q == DIV_IDLE) & start_i & ~cancel_i;
  assign last_iter = (state_q == DIV_RUN) & (cnt_q == CntW'(Iters - 1));

  always_comb begin
    state_d = state_q;
    if (cancel_i) begin
      state_d = DIV_IDLE;
    end else begin
      unique case (state_q)
        DIV_IDLE: if (start_i) state_d = DIV_RUN;
        DIV_RUN:  if (last_iter) state_d = DIV_DONE;
        DIV_DONE: if (e1_adv_i) state_d = DIV_IDLE;
        default:  state_d = DIV_IDLE;
      endcase
    end
  end

  always_comb begin
    if (state_q == DIV_RUN) begin
      cnt_d = cnt_q + 1'b1;
    end else begin
      cnt_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
      cnt_q   <= '0;
    end else begin
      state_q <= state_d;
      cnt_q   <= cnt_d;
    end
  end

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
    end else if (state_q == DIV_RUN) begin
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
  assign done_o   = (state_q == DIV_DONE);
  assign busy_o   = (state_q != DIV_IDLE);

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // E1 is held while the divide runs: the instruction cannot leave before done_o.
  a_div_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (accept || (state_q == DIV_RUN)) |-> !e1_adv_i
  )
  else $error("od_div: E1 advanced before the divide finished");

  // Fixed latency: without a cancel, done_o rises in cycle DIV_CYCLES counting the start as 1.
  a_div_latency :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    accept ##1 (!cancel_i [*(DIV_CYCLES-2)]) |=> done_o
  )
  else $error("od_div: done_o not in cycle DIV_CYCLES");

  a_div_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> !done_o [* (DIV_CYCLES - 2)])
  else $error("od_div: done_o before cycle DIV_CYCLES");

  // A cancel always leaves the divider idle in the next cycle.
  a_div_cancel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_i |=> (state_q == DIV_IDLE))
  else $error("od_div: cancel did not return to idle");

  a_div_state_legal :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    state_q inside {DIV_IDLE, DIV_RUN, DIV_DONE}
  )
  else $error("od_div: illegal state");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
