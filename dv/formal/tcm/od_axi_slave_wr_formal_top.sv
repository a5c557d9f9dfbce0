// od_axi_slave_wr_formal_top: formal harness of the AXI-slave write path. The AXI inputs and the
// lane grants are free (chosen by the solver in every cycle); the checkers bound by
// od_axi_slave_wr_bind.sv and od_axi_slave_ax_bind.sv hold the models, the environment
// assumption and the assertions. Outstanding sets axis_outstanding and Sensor selects the
// configuration whose TCM map the burst decode uses.
module od_axi_slave_wr_formal_top
  import od_axi_slave_pkg::*;
#(
    parameter  int unsigned Outstanding = 4,
    parameter  bit          Sensor      = 1'b0,
    localparam int unsigned NB          = od_tcm_pkg::TCM_NUM_BANKS
) (
    // Clock and reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // AXI4 slave
    input  od_axi_pkg::slv_req_t          axi_req_i,
    output od_axi_pkg::slv_rsp_t          axi_rsp_o,
    // Bank lanes
    output logic                 [NB-1:0] lane_valid_o,
    output wr_word_t             [NB-1:0] lane_word_o,
    input  logic                 [NB-1:0] lane_pop_i
);

  function automatic od_pkg::od_cfg_t cfg_with(int unsigned n);
    od_pkg::od_cfg_t c;
    c                  = Sensor ? od_pkg::OD_CFG_SENSOR_HUB : od_pkg::OD_CFG_NPU_CONTROL;
    c.axis_outstanding = n;
    return c;
  endfunction

  od_axi_slave_wr #(
      .Cfg      (cfg_with(Outstanding)),
      .axi_req_t(od_axi_pkg::slv_req_t),
      .axi_rsp_t(od_axi_pkg::slv_rsp_t)
  ) u_wr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .axi_req_i   (axi_req_i),
      .axi_rsp_o   (axi_rsp_o),
      .lane_valid_o(lane_valid_o),
      .lane_word_o (lane_word_o),
      .lane_pop_i  (lane_pop_i)
  );

endmodule
