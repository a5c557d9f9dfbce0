// od_rst_sync: reset synchronizer, asynchronous assertion and synchronous release.
// Function: rst_no goes low as soon as rst_ni goes low (no clock needed) and goes high on the
// Stages-th rising edge of clk_i after rst_ni went high, so every flop of the domain leaves reset
// in the same cycle, clear of the recovery/removal window.
// Latency: assertion is combinational through the flop's asynchronous clear; release takes Stages
// cycles of clk_i.
// Test: test_mode_i selects rst_ni directly so the reset is controllable from the pin during scan.
// Timing: the flops are named sync_q; sync_q[0] has its data input tied high, so only the reset
// release is asynchronous to clk_i.
module od_rst_sync #(
    parameter int unsigned Stages = 2  // flops in the release chain, at least 2
) (
    // Clock of the domain that receives the reset
    input  logic clk_i,        // destination clock
    // Reset input and synchronized reset
    input  logic rst_ni,       // asynchronous reset request, active low
    input  logic test_mode_i,  // scan test: bypass the chain, rst_no follows rst_ni
    output logic rst_no        // reset for the clk_i domain, active low
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (Stages < 2) begin : g_check_stages
    $error("od_rst_sync: Stages must be at least 2");
  end

  // -----------------------------------------------------------------------------------------------
  // Release chain: cleared asynchronously, fills with ones from sync_q[0] to sync_q[Stages-1]
  // -----------------------------------------------------------------------------------------------
  logic [Stages-1:0] sync_q;
  logic [Stages-1:0] sync_d;

  assign sync_d = {sync_q[Stages-2:0], 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= sync_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Output with scan bypass
  // -----------------------------------------------------------------------------------------------
  assign rst_no = test_mode_i ? rst_ni : sync_q[Stages-1];

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions sample the asynchronous reset at the clock; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // A falling reset request is passed on without waiting for a clock edge.
  a_rst_assert :
  assert property (@(posedge clk_i) $fell(rst_ni) |-> !rst_no)
  else $error("od_rst_sync: rst_no high after rst_ni fell");

  // rst_no stays low while rst_ni is low (from the second edge in reset, so a reset that is
  // already low when simulation starts is covered too).
  a_rst_hold :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !rst_no)
  else $error("od_rst_sync: rst_no high while rst_ni is low");

  // Release on exactly the Stages-th rising edge after rst_ni rose. A counter of edges since the
  // last reset request is the reference; unlike a property over sampled values it also sees a
  // reset pulse shorter than a clock cycle.
  int unsigned sva_edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_edges_q <= 0;
    end else if (sva_edges_q < Stages) begin
      sva_edges_q <= sva_edges_q + 1;
    end
  end

  a_rst_release :
  assert property (
    @(posedge clk_i) disable iff (test_mode_i || !rst_ni) rst_no == (sva_edges_q == Stages)
  )
  else $error("od_rst_sync: rst_no released early or late (%0d edges since reset)", sva_edges_q);

  // In test mode the reset follows the pin.
  a_rst_bypass :
  assert property (@(posedge clk_i) test_mode_i |-> (rst_no == rst_ni))
  else $error("od_rst_sync: test-mode bypass broken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
