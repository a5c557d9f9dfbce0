// od_arb_rr_formal_top: formal harness of od_arb_rr. Requests and ready are free in every cycle
// (requests may also drop before they are granted); od_arb_props holds the assertions.
module od_arb_rr_formal_top #(
    parameter  int unsigned N    = 4,
    localparam int unsigned IdxW = (N > 1) ? unsigned'($clog2(N)) : 32'd1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            ready_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] idx_o
);

  od_arb_rr #(
      .N(N)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .ready_i(ready_i),
      .gnt_o  (gnt_o),
      .idx_o  (idx_o)
  );

  od_arb_props #(
      .N         (N),
      .RoundRobin(1'b1)
  ) u_props (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .ready_i(ready_i),
      .gnt_o  (gnt_o),
      .idx_o  (idx_o)
  );

endmodule
