// od_rdc_handshake_env: the reset environment that the design gives od_rdc_handshake, for its
// formal harness and the equivalence miter of its mutant rows: the combined reset is od_rst_both
// of the two resets, and the responder's view of the requester reset is a flag that the requester
// reset clears, taken into the clock through a two-flop od_sync reset by the combined reset, as
// in the debug unit (doc/debug.rst, Resets).
module od_rdc_handshake_env (
    input  logic clk_i,
    input  logic rst_src_ni,   // requester reset
    input  logic rst_dst_ni,   // responder reset
    output logic rst_both_no,  // combined reset
    output logic src_live_o    // the requester is out of reset, as the responder sees it
);

  logic src_up_q;

  od_rst_both #(
      .Stages(2)
  ) u_rst_both (
      .clk_i      (clk_i),
      .rst_a_ni   (rst_src_ni),
      .rst_b_ni   (rst_dst_ni),
      .test_mode_i(1'b0),
      .rst_no     (rst_both_no)
  );

  always_ff @(posedge clk_i or negedge rst_src_ni) begin
    if (!rst_src_ni) begin
      src_up_q <= 1'b0;
    end else begin
      src_up_q <= 1'b1;
    end
  end

  od_sync #(
      .Stages    (2),
      .Width     (1),
      .ResetValue(1'b0)
  ) u_sync_live (
      .clk_i (clk_i),
      .rst_ni(rst_both_no),
      .d_i   (src_up_q),
      .q_o   (src_live_o)
  );

endmodule
