// od_rst_sync_formal_top: formal harness of od_rst_sync. The reset request and the test mode are
// free (chosen by the solver in every cycle, the reset also between edges: the proof runs with
// multiclock on, so the asynchronous clear is modelled); od_rst_sync_props holds the model and
// the assertions. Stages is set per task in od_rst_sync.sby.
module od_rst_sync_formal_top #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_mode_i,
    output logic rst_no
);

  od_rst_sync #(
      .Stages(Stages)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_no)
  );

  od_rst_sync_props #(
      .Stages(Stages)
  ) u_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_no)
  );

endmodule
