// od_iter_ctrl: sequencer of a fixed-length iterative operation that occupies one pipeline
// stage (the integer divider, the FP divide and square root).
// Function: states IDLE, SETUP (only with Setup = 1), RUN and DONE. A start accepted in IDLE
// (cycle 1: the user loads its operands) is followed by Setup set-up cycles and Iters iteration
// cycles (run_o; last_o marks the last), then DONE until the operation leaves the stage.
// Latency: done_o from cycle Setup + Iters + 2 counting the accepted start as cycle 1,
// independent of the operands.
// Handshakes: start_i is a level ("the stage holds the operation"), sampled only in IDLE.
// cancel_i returns the sequencer to IDLE at the end of any cycle and has priority over start_i;
// a start in the next cycle is accepted. leave_i (the stage advances) ends DONE. busy_o and
// done_o are decoded from the state register only, so a stall built from them is registered.
module od_iter_ctrl #(
    parameter int unsigned Iters = 32,  // iteration cycles, at least 2
    parameter int unsigned Setup = 0    // set-up cycles after the accepted start: 0 or 1
) (
    // Clock and reset
    input  logic clk_i,     // clock
    input  logic rst_ni,    // asynchronous reset, active low
    // Operation control
    input  logic start_i,   // the stage holds an operation; sampled in IDLE
    input  logic cancel_i,  // abandon the operation (kill of the stage)
    input  logic leave_i,   // the stage advances: a finished operation leaves
    // Sequence
    output logic idle_o,    // no operation accepted
    output logic accept_o,  // start accepted this cycle (cycle 1): load the operands
    output logic setup_o,   // set-up cycle (cycle 2 with Setup = 1)
    output logic run_o,     // iteration cycle
    output logic last_o,    // the last iteration cycle
    output logic busy_o,    // accepted and not left (cycle 2 onward)
    output logic done_o     // the result is final (cycle Setup + Iters + 2 onward)
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (Iters < 2) begin : g_check_iters
    $error("od_iter_ctrl: Iters must be at least 2");
  end
  if (Setup > 1) begin : g_check_setup
    $error("od_iter_ctrl: Setup must be 0 or 1");
  end

  localparam int unsigned CntW = $clog2(Iters);

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,  // no operation accepted
    SEQ_SETUP = 2'd1,  // set-up cycle
    SEQ_RUN   = 2'd2,  // iterating
    SEQ_DONE  = 2'd3   // result final, waiting for the operation to leave the stage
  } seq_e;

  // The state entered after the accepted start
  localparam seq_e SeqFirst = (Setup != 0) ? SEQ_SETUP : SEQ_RUN;

  // -----------------------------------------------------------------------------------------------
  // State and iteration counter
  // -----------------------------------------------------------------------------------------------
  seq_e            state_q;
  seq_e            state_d;
  logic [CntW-1:0] cnt_q;  // iteration index
  logic [CntW-1:0] cnt_d;

  assign idle_o   = (state_q == SEQ_IDLE);
  assign accept_o = idle_o & start_i & ~cancel_i;
  assign setup_o  = (state_q == SEQ_SETUP);
  assign run_o    = (state_q == SEQ_RUN);
  assign last_o   = run_o & (cnt_q == CntW'(Iters - 1));
  assign busy_o   = ~idle_o;
  assign done_o   = (state_q == SEQ_DONE);

  always_comb begin
    state_d = state_q;
    if (cancel_i) begin
      state_d = SEQ_IDLE;
    end else begin
      unique case (state_q)
        SEQ_IDLE:  if (start_i) state_d = SeqFirst;
        SEQ_SETUP: state_d = SEQ_RUN;
        SEQ_RUN:   if (last_o) state_d = SEQ_DONE;
        SEQ_DONE:  if (leave_i) state_d = SEQ_IDLE;
        default:   state_d = SEQ_IDLE;
      endcase
    end
  end

  // The count runs in RUN only and is zero on entry to RUN (it is cleared in every other state)
  always_comb begin
    if (run_o) begin
      cnt_d = cnt_q + 1'b1;
    end else begin
      cnt_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_IDLE;
      cnt_q   <= '0;
    end else begin
      state_q <= state_d;
      cnt_q   <= cnt_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned Cycles = Setup + Iters + 2;  // from the accepted start to done_o

  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // The stage is held while the operation runs: it cannot leave before done_o.
  a_iter_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (accept_o || setup_o || run_o) |-> !leave_i
  )
  else $error("od_iter_ctrl: the stage advanced before the operation finished");

  // Fixed latency: without a cancel, done_o rises in cycle Cycles counting the start as 1.
  a_iter_latency :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    accept_o ##1 (!cancel_i [*(Cycles-2)]) |=> done_o
  )
  else $error("od_iter_ctrl: done_o not in cycle %0d", Cycles);

  a_iter_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_o |=> !done_o [* (Cycles - 2)])
  else $error("od_iter_ctrl: done_o before cycle %0d", Cycles);

  // A cancel always leaves the sequencer idle in the next cycle.
  a_iter_cancel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_i |=> idle_o)
  else $error("od_iter_ctrl: cancel did not return to idle");

  a_iter_state_legal :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (state_q inside {SEQ_IDLE, SEQ_RUN, SEQ_DONE}) || ((Setup != 0) && setup_o)
  )
  else $error("od_iter_ctrl: illegal state");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
