// od_rst_both_props: properties of od_rst_both observed at its ports, written from the
// od_rst_both section of doc/common.rst, proved with free inputs that change at any time
// between clock edges (multiclock on). Immediate assertions (FORMAL); the cell holds them again
// as concurrent SVA for Verilator (the exact delay as the release edge that it gives).
// Model: the rising clock edges at which both inputs were low (or either high) in a row, cleared
// when the request changes; the request as sampled at the last Stages rising edges.
// Properties: outside test mode rst_no is low once both inputs have been low at Stages rising
// edges in a row, and high once either has been high at Stages edges in a row, however the
// inputs move between the edges, and it is the request as sampled at the Stages-th last rising
// edge (it changes on exactly the Stages-th edge after the request); in test mode it equals
// the request. That it changes only at clock edges is its structure (a flop output), not a
// property here.
module od_rst_both_props #(
    parameter int unsigned Stages = 2
) (
    input logic clk_i,
    input logic rst_a_ni,
    input logic rst_b_ni,
    input logic test_mode_i,
    input logic rst_no
);

`ifdef FORMAL
  localparam int unsigned CntW = $clog2(Stages + 1);

  logic            req_n;
  logic [CntW-1:0] low_q = '0;  // edges with the request low in a row
  logic [CntW-1:0] high_q = '0;  // edges with the request high in a row
  assign req_n = rst_a_ni | rst_b_ni;

  always_ff @(posedge clk_i or posedge req_n) begin
    if (req_n) begin
      low_q <= '0;
    end else if (32'(low_q) < Stages) begin
      low_q <= low_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge req_n) begin
    if (!req_n) begin
      high_q <= '0;
    end else if (32'(high_q) < Stages) begin
      high_q <= high_q + 1'b1;
    end
  end

  // The request as sampled at the last Stages rising edges (samp_q[0] the last), valid once
  // Stages edges have passed since the start (edges_q)
  logic [Stages-1:0] samp_q;
  logic [  CntW-1:0] edges_q = '0;

  always_ff @(posedge clk_i) begin
    samp_q <= {samp_q[Stages-2:0], req_n};
    if (32'(edges_q) < Stages) begin
      edges_q <= edges_q + 1'b1;
    end
  end

  logic p_assert;
  logic p_release;
  logic p_edge;
  logic p_bypass;

  assign p_assert    = test_mode_i || (32'(low_q) < Stages) || !rst_no;
  assign p_release   = test_mode_i || (32'(high_q) < Stages) || rst_no;
  assign p_edge      = test_mode_i || (32'(edges_q) < Stages) || (rst_no == samp_q[Stages-1]);
  assign p_bypass    = !test_mode_i || (rst_no == req_n);

  always_comb begin
    f_assert : assert (p_assert);
    f_release : assert (p_release);
    f_edge : assert (p_edge);
    f_bypass : assert (p_bypass);
  end
`endif

endmodule
