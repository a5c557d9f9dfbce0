// od_rst_both_formal_top: formal harness of od_rst_both. The clock and both input resets are
// free (multiclock on: the solver places every edge and every input change, so an input may
// assert at any time between clock edges); the chain starts in any state. od_rst_both_props
// holds the model and the assertions. Stages is set per task in od_rst_both.sby.
module od_rst_both_formal_top #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_a_ni,
    input  logic rst_b_ni,
    input  logic test_mode_i,
    output logic rst_no
);

  od_rst_both #(
      .Stages(Stages)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_a_ni   (rst_a_ni),
      .rst_b_ni   (rst_b_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_no)
  );

  od_rst_both_props #(
      .Stages(Stages)
  ) u_props (
      .clk_i      (clk_i),
      .rst_a_ni   (rst_a_ni),
      .rst_b_ni   (rst_b_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_no)
  );

endmodule
