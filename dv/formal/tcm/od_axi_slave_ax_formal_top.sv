// od_axi_slave_ax_formal_top: formal harness of od_axi_slave_ax. Every input is free (chosen by
// the solver in every cycle); od_axi_slave_ax_props beside the queue holds the model, the
// burst_done assumption and the assertions. Outstanding sets axis_outstanding of the npu-control
// configuration (od_axi_slave_ax.sby runs 1, 2 (sensor-hub), 4 (npu-control) and 8).
module od_axi_slave_ax_formal_top
  import od_axi_slave_pkg::*;
#(
    parameter int unsigned Outstanding = 4
) (
    // Clock and reset
    input  logic       clk_i,
    input  logic       rst_ni,
    // Request channel
    input  logic       ax_valid_i,
    output logic       ax_ready_o,
    input  logic [3:0] ax_id_i,
    input  ax_t        ax_i,
    // FIFO head
    output logic       head_valid_o,
    input  logic       head_ready_i,
    output logic [3:0] head_id_o,
    output ax_t        head_o,
    // Response side
    input  logic       burst_done_i
);

  function automatic od_pkg::od_cfg_t cfg_with(int unsigned n);
    od_pkg::od_cfg_t c;
    c                  = od_pkg::OD_CFG_NPU_CONTROL;
    c.axis_outstanding = n;
    return c;
  endfunction

  od_axi_slave_ax #(
      .Cfg (cfg_with(Outstanding)),
      .id_t(logic [3:0])
  ) u_ax (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_valid_i  (ax_valid_i),
      .ax_ready_o  (ax_ready_o),
      .ax_id_i     (ax_id_i),
      .ax_i        (ax_i),
      .head_valid_o(head_valid_o),
      .head_ready_i(head_ready_i),
      .head_id_o   (head_id_o),
      .head_o      (head_o),
      .burst_done_i(burst_done_i)
  );

  od_axi_slave_ax_props #(
      .NOut      (Outstanding),
      .IdW       (4),
      .AxW       ($bits(ax_t)),
      .Depth     (AX_DEPTH),
      .AssumeDone(1'b1)
  ) u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_valid_i  (ax_valid_i),
      .ax_ready_o  (ax_ready_o),
      .ax_id_i     (ax_id_i),
      .ax_i        (ax_i),
      .head_valid_o(head_valid_o),
      .head_ready_i(head_ready_i),
      .head_id_o   (head_id_o),
      .head_o      (head_o),
      .burst_done_i(burst_done_i)
  );

endmodule
