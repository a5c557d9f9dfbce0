// od_arb_fixed_formal_top: formal harness of od_arb_fixed. Requests are free in every cycle;
// od_arb_props holds the assertions (the clock only steps the checker).
module od_arb_fixed_formal_top #(
    parameter  int unsigned N    = 4,
    localparam int unsigned IdxW = (N > 1) ? unsigned'($clog2(N)) : 32'd1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] idx_o,
    output logic            any_o
);

  od_arb_fixed #(
      .N(N)
  ) u_dut (
      .req_i(req_i),
      .gnt_o(gnt_o),
      .idx_o(idx_o),
      .any_o(any_o)
  );

  od_arb_props #(
      .N         (N),
      .RoundRobin(1'b0)
  ) u_props (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .ready_i(1'b0),
      .gnt_o  (gnt_o),
      .idx_o  (idx_o)
  );

  // any_o is specific to the fixed arbiter.
  always_comb begin
    f_any : assert (any_o == (req_i != '0));
  end

endmodule
