// od_sync: multi-flop synchronizer for level signals entering the clk_i domain.
// Function: each bit of d_i passes through a chain of Stages flops clocked by clk_i; q_o is the
// last flop. Bits are synchronized independently: a multi-bit d_i is only safe when at most one
// bit changes at a time (Gray code, toggles) or when the value is stable for Stages cycles.
// Latency: Stages cycles of clk_i from a d_i change to q_o, plus up to one cycle of sampling
// uncertainty in silicon (simulation shows exactly Stages cycles).
// Reset: asynchronous, active low; every stage resets to ResetValue.
// Timing: the first stage samples an asynchronous input; the flops are named sync_q so the SDC can
// mark the paths into sync_q[0] as asynchronous and keep the stages placed close together.
module od_sync #(
    parameter int unsigned             Stages     = 2,  // flops in the chain, at least 2
    parameter int unsigned             Width      = 1,  // independent bits
    parameter logic        [Width-1:0] ResetValue = '0  // value of every stage during reset
) (
    // Destination clock domain
    input  logic             clk_i,   // destination clock
    input  logic             rst_ni,  // destination reset, asynchronous, active low
    // Asynchronous input and synchronized output
    input  logic [Width-1:0] d_i,     // signal from another clock domain or an asynchronous pin
    output logic [Width-1:0] q_o      // d_i synchronized to clk_i
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (Stages < 2) begin : g_check_stages
    $error("od_sync: Stages must be at least 2");
  end
  if (Width < 1) begin : g_check_width
    $error("od_sync: Width must be at least 1");
  end

  // -----------------------------------------------------------------------------------------------
  // Synchronizer chain: sync_q[0] samples the asynchronous input, sync_q[Stages-1] drives q_o
  // -----------------------------------------------------------------------------------------------
  logic [Stages-1:0][Width-1:0] sync_q;
  logic [Stages-1:0][Width-1:0] sync_d;

  assign sync_d = {sync_q[Stages-2:0], d_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= {Stages{ResetValue}};
    end else begin
      sync_q <= sync_d;
    end
  end

  assign q_o = sync_q[Stages-1];

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions sample the asynchronous reset at the clock; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // Out of reset for Stages cycles, the output is the input of Stages cycles ago. A counter of
  // edges since the last reset request (also a pulse shorter than a cycle) enables the check.
  int unsigned sva_edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_edges_q <= 0;
    end else if (sva_edges_q < Stages) begin
      sva_edges_q <= sva_edges_q + 1;
    end
  end

  a_sync_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sva_edges_q == Stages) |-> (q_o == $past(
      d_i, Stages
  )))
  else $error("od_sync: q_o is not d_i delayed by Stages cycles");

  // During reset the output shows the reset value (checked from the second clock edge in reset,
  // so a reset that is already low when simulation starts is covered too).
  a_sync_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> (q_o == ResetValue))
  else $error("od_sync: q_o differs from ResetValue during reset");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
