// od_rst_both: combined reset, asserted only while both input resets are asserted.
// Function: the request rst_a_ni | rst_b_ni (low while both inputs are low) passes a chain of
// Stages flops of clk_i; rst_no is the last flop, so it changes only at rising clock edges and
// every assertion lasts whole cycles. The OR of two active-low resets could instead fall for a
// moment when one input is released just as the other asserts (a pulse below a flop's minimum
// reset width, released at no controlled time); the chain turns any overlap into whole cycles
// or nothing.
// Latency: rst_no falls on the Stages-th rising edge after both inputs are low (one more in
// silicon: an input asserts asynchronously) and rises on exactly the Stages-th edge after either
// input rises (the inputs are od_rst_sync outputs, released at clock edges).
// Reset: the chain has no reset of its own (it is the reset); it is defined Stages edges after
// the clock starts, so at power-on both inputs are held low for at least Stages + 1 cycles of a
// running clock. Test: test_mode_i passes the request straight to rst_no.
// Timing: the flops are named sync_q; sync_q[0] samples an asynchronous level (SDC false path).
module od_rst_both #(
    parameter int unsigned Stages = 2  // flops in the chain, at least 2
) (
    // Clock of the flops that the combined reset serves
    input  logic clk_i,        // clock
    // Input resets (each released in clk_i) and the combined reset
    input  logic rst_a_ni,     // first reset, active low
    input  logic rst_b_ni,     // second reset, active low
    input  logic test_mode_i,  // scan test: rst_no follows the request directly
    output logic rst_no        // asserted (low) only while both inputs are asserted
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (Stages < 2) begin : g_check_stages
    $error("od_rst_both: Stages must be at least 2");
  end

  // -----------------------------------------------------------------------------------------------
  // Request and synchronizing chain
  // -----------------------------------------------------------------------------------------------
  logic              req_n;  // low while both input resets are asserted
  logic [Stages-1:0] sync_q;
  logic [Stages-1:0] sync_d;

  assign req_n  = rst_a_ni | rst_b_ni;
  assign sync_d = {sync_q[Stages-2:0], req_n};

  // The chain is the reset itself: no reset, no enable; it follows the request every cycle.
  always_ff @(posedge clk_i) begin : p_sync
    sync_q <= sync_d;
  end

  assign rst_no = test_mode_i ? req_n : sync_q[Stages-1];

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions sample the asynchronous inputs at the clock; no logic is built from them.
  /* verilator lint_off SYNCASYNCNET */
  // Once the request has been low (high) at Stages + 1 consecutive edges, the chain holds it in
  // every stage: the output is asserted (released). Written over sampled repetitions, so no
  // initial value of the chain is assumed.
  a_rst_both_assert :
  assert property (@(posedge clk_i) disable iff (test_mode_i) (!req_n) [* Stages + 1] |-> !rst_no)
  else $error("od_rst_both: rst_no not asserted Stages edges after both resets");

  a_rst_both_release :
  assert property (@(posedge clk_i) disable iff (test_mode_i) req_n [* Stages + 1] |-> rst_no)
  else $error("od_rst_both: rst_no not released Stages edges after a reset release");

  // Release on exactly the Stages-th edge: once the request has been low at Stages edges in a
  // row (the chain holds only the request), the output stays low at the edge at which the
  // request is first seen high and at the next Stages - 1 edges, and is high at the edge after.
  a_rst_both_release_edge :
  assert property (@(posedge clk_i) disable iff (test_mode_i)
    (!req_n) [* Stages] ##1 req_n |-> (!rst_no) [* Stages] ##1 rst_no)
  else $error("od_rst_both: rst_no not released on the Stages-th edge after a reset release");

  // In test mode the output is the request.
  a_rst_both_bypass :
  assert property (@(posedge clk_i) test_mode_i |-> (rst_no == req_n))
  else $error("od_rst_both: test-mode bypass broken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
