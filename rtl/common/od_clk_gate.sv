// od_clk_gate: integrated clock gate, behavioural latch-and-AND model.
// Function: clk_o = clk_i AND the enable latched while clk_i is low. The latch is transparent in
// the low phase and holds in the high phase, so an enable change during the high phase cannot
// cut or extend a pulse of clk_o (glitch-free gating).
// Timing: en_i and test_en_i must settle before the rising edge of clk_i (setup to the latch
// closing edge); the gated clock has the clk_i edges and no extra cycle of latency: an enable set
// in cycle n lets the rising edge that ends cycle n through.
// test_en_i forces the clock on during scan shift.
// This cell holds the only intended latch of the design (icg_en_latch, attribute
// od_intended_latch). The elaboration check flattens the design and whitelists exactly the
// latches that drive a wire with that attribute. Synthesis may map this cell to the platform's
// integrated clock-gate cell.
module od_clk_gate (
    // Clock in and enables
    input  logic clk_i,      // free-running clock
    input  logic en_i,       // functional enable, from the clk_i domain
    input  logic test_en_i,  // scan enable: clock always on
    // Gated clock
    output logic clk_o       // gated clock
);

  // -----------------------------------------------------------------------------------------------
  // Enable latch: transparent while clk_i is low (the one intended latch of the design)
  // -----------------------------------------------------------------------------------------------
  // Named icg_en_latch and marked od_intended_latch so the elaboration check can whitelist this
  // latch by name or attribute after the hierarchy is flattened.
  (* od_intended_latch *) logic icg_en_latch;

  always_latch begin
    if (!clk_i) begin
      icg_en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & icg_en_latch;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // At the rising edge the latch holds the enable that was set up before the edge.
  a_clk_gate_latch :
  assert property (@(posedge clk_i) icg_en_latch == (en_i | test_en_i))
  else $error("od_clk_gate: latched enable differs from the enable at the clock edge");

  // Scan enable keeps the clock running.
  a_clk_gate_test :
  assert property (@(posedge clk_i) test_en_i |-> icg_en_latch)
  else $error("od_clk_gate: clock gated off in scan mode");
`endif

endmodule
