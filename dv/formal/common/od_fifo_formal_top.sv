// od_fifo_formal_top: formal harness of od_fifo. Every input is free (chosen by the solver in
// every cycle); od_fifo_props holds the model and the assertions. Depth and FallThrough are set
// per task in od_fifo.sby; the word is DataW bits wide.
module od_fifo_formal_top #(
    parameter  int unsigned Depth       = 3,
    parameter  bit          FallThrough = 1'b0,
    parameter  int unsigned DataW       = 4,
    localparam int unsigned CntW        = unsigned'($clog2(Depth + 1))
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             in_valid_i,
    input  logic [DataW-1:0] in_data_i,
    input  logic             out_ready_i,
    input  logic             track_i,
    output logic             in_ready_o,
    output logic             out_valid_o,
    output logic [DataW-1:0] out_data_o,
    output logic [ CntW-1:0] count_o
);

  od_fifo #(
      .Depth      (Depth),
      .T          (logic [DataW-1:0]),
      .FallThrough(FallThrough)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count_o)
  );

  od_fifo_props #(
      .Depth      (Depth),
      .DataW      (DataW),
      .FallThrough(FallThrough)
  ) u_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count_o),
      .track_i    (track_i)
  );

endmodule
