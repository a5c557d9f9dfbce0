// od_clk_gate: integrated clock gate.
// Function: clk_o = clk_i AND the enable latched while clk_i is low. The latch is transparent in
// the low phase and holds in the high phase, so an enable change during the high phase cannot
// cut or extend a pulse of clk_o (glitch-free gating).
// Timing: en_i and test_en_i must settle before the rising edge of clk_i (setup to the latch
// closing edge); the gated clock has the clk_i edges and no extra cycle of latency: an enable set
// in cycle n lets the rising edge that ends cycle n through.
// test_en_i forces the clock on during scan shift.
// Implementation: with OD_ASAP7_CELLS (set by the synthesis flow only, syn/common.mk) the ASAP7
// integrated clock-gate cell ICGx1_ASAP7_75t_R (CLK, ENA, SE, GCLK; Liberty
// clock_gating_integrated_cell latch_posedge_precontrol): STA times ENA and SE as clock-gating
// setup and hold checks to the rising CLK edge, with no latch time borrowing. Simulation (also
// the macro build), lint and the elaboration check use the latch-and-AND model, which holds the
// only intended latch of the design (icg_en_latch, attribute od_intended_latch).
module od_clk_gate (
    // Clock in and enables
    input  logic clk_i,      // free-running clock
    input  logic en_i,       // functional enable, from the clk_i domain
    input  logic test_en_i,  // scan enable: clock always on
    // Gated clock
    output logic clk_o       // gated clock
);

`ifdef OD_ASAP7_CELLS
  // -----------------------------------------------------------------------------------------------
  // ASAP7 integrated clock gate: GCLK = CLK & latch(ENA | SE), latch transparent while CLK is low
  // -----------------------------------------------------------------------------------------------
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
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
`endif

endmodule
