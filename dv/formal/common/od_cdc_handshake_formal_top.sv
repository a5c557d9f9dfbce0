// od_cdc_handshake_formal_top: formal harness of od_cdc_handshake. Both clocks and every input
// are free (multiclock on: the solver chooses every edge of each clock, so all phase relations
// and frequency ratios are covered); one reset drives both domains, as the module requires.
// od_cdc_handshake_props holds the model and the assertions. SyncStages is set per task in
// od_cdc_handshake.sby; the word is DataW bits wide.
module od_cdc_handshake_formal_top #(
    parameter int unsigned SyncStages = 2,
    parameter int unsigned DataW      = 4
) (
    input  logic             clk_src_i,
    input  logic             clk_dst_i,
    input  logic             rst_ni,
    input  logic             src_valid_i,
    input  logic [DataW-1:0] src_data_i,
    input  logic             dst_ready_i,
    output logic             src_ready_o,
    output logic             dst_valid_o,
    output logic [DataW-1:0] dst_data_o
);

  od_cdc_handshake #(
      .T         (logic [DataW-1:0]),
      .SyncStages(SyncStages)
  ) u_dut (
      .clk_src_i  (clk_src_i),
      .rst_src_ni (rst_ni),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready_o),
      .src_data_i (src_data_i),
      .clk_dst_i  (clk_dst_i),
      .rst_dst_ni (rst_ni),
      .dst_valid_o(dst_valid_o),
      .dst_ready_i(dst_ready_i),
      .dst_data_o (dst_data_o)
  );

  od_cdc_handshake_props #(
      .DataW     (DataW),
      .SyncStages(SyncStages)
  ) u_props (
      .clk_src_i  (clk_src_i),
      .rst_src_ni (rst_ni),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready_o),
      .src_data_i (src_data_i),
      .clk_dst_i  (clk_dst_i),
      .rst_dst_ni (rst_ni),
      .dst_valid_o(dst_valid_o),
      .dst_ready_i(dst_ready_i),
      .dst_data_o (dst_data_o)
  );

endmodule
