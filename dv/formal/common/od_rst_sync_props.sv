// od_rst_sync_props: properties of od_rst_sync observed at its ports, written from the
// od_rst_sync section of doc/common.rst. Instantiated by the formal top (FORMAL defined:
// immediate assertions, which SymbiYosys takes) and bound into every od_rst_sync of the
// top-level bench by od_rst_sync_bind.sv (concurrent SVA for Verilator); both forms check the
// same expressions.
// Model: the rising clock edges since rst_ni last went low, saturated at Stages.
// Properties: rst_no is low whenever rst_ni is low (assertion without a clock); outside test
// mode rst_no rises on exactly the Stages-th edge after the release and then stays high while
// rst_ni stays high; in test mode rst_no follows rst_ni.
module od_rst_sync_props #(
    parameter int unsigned Stages = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,
    input logic rst_no
);

  localparam int unsigned EdgeW = $clog2(Stages + 1);

  // -----------------------------------------------------------------------------------------------
  // Model: edges since the last reset request, cleared asynchronously like the chain
  // -----------------------------------------------------------------------------------------------
  logic [EdgeW-1:0] edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= '0;
    end else if (32'(edges_q) < Stages) begin
      edges_q <= edges_q + 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions
  // -----------------------------------------------------------------------------------------------
  logic p_assert;
  logic p_release;
  logic p_bypass;

  assign p_assert  = rst_ni || !rst_no;
  assign p_release = test_mode_i || !rst_ni || (rst_no == (32'(edges_q) == Stages));
  assign p_bypass  = !test_mode_i || (rst_no == rst_ni);

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: immediate assertions, checked in every step (the chain starts in reset)
  // -----------------------------------------------------------------------------------------------
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    f_assert : assert (p_assert);
    f_release : assert (p_release);
    f_bypass : assert (p_bypass);
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions, sampled at the clock
  // -----------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  a_assert :
  assert property (@(posedge clk_i) p_assert)
  else $error("od_rst_sync_props: rst_no high while rst_ni is low");
  a_release :
  assert property (@(posedge clk_i) p_release)
  else $error("od_rst_sync_props: rst_no %0d after %0d edges", rst_no, edges_q);
  a_bypass :
  assert property (@(posedge clk_i) p_bypass)
  else $error("od_rst_sync_props: test-mode bypass broken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
