// od_axi_slave_rd_formal_top: formal harness of the AXI-slave read path. The AXI inputs, the
// lane grants and the read data are free (chosen by the solver in every cycle); the lane read
// data is valid exactly in the cycle after each grant, as a bank returns it. The checkers bound
// by od_axi_slave_rd_bind.sv and od_axi_slave_ax_bind.sv hold the models, the environment
// assumptions and the assertions. Outstanding sets axis_outstanding and Sensor selects the
// configuration whose TCM map the burst decode uses.
module od_axi_slave_rd_formal_top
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
    output rd_word_t             [NB-1:0] lane_word_o,
    input  logic                 [NB-1:0] lane_pop_i,
    input  beat_data_t           [NB-1:0] lane_rdata_i
);

  function automatic od_pkg::od_cfg_t cfg_with(int unsigned n);
    od_pkg::od_cfg_t c;
    c                  = Sensor ? od_pkg::OD_CFG_SENSOR_HUB : od_pkg::OD_CFG_NPU_CONTROL;
    c.axis_outstanding = n;
    return c;
  endfunction

  // Bank model: read data in the cycle after the grant
  logic [NB-1:0] rvalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= '0;
    end else begin
      rvalid_q <= lane_pop_i;
    end
  end

  od_axi_slave_rd #(
      .Cfg      (cfg_with(Outstanding)),
      .axi_req_t(od_axi_pkg::slv_req_t),
      .axi_rsp_t(od_axi_pkg::slv_rsp_t)
  ) u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi_req_i    (axi_req_i),
      .axi_rsp_o    (axi_rsp_o),
      .lane_valid_o (lane_valid_o),
      .lane_word_o  (lane_word_o),
      .lane_pop_i   (lane_pop_i),
      .lane_rvalid_i(rvalid_q),
      .lane_rdata_i (lane_rdata_i)
  );

endmodule
