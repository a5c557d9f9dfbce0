// od_lint_sensor: lint and elaboration wrapper that instantiates od_dsp_top in the sensor-hub
// configuration with every port connected to a top-level port of the same type.
module od_lint_sensor
  import od_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     dbg_clk_i,
    input  logic                                                     dbg_rst_ni,
    input  logic                                                     test_mode_i,
    input  logic                 [                             31:0] boot_addr_i,
    input  logic                 [                             31:0] hart_id_i,
    input  logic                                                     ecc_init_i,
    output od_axi_pkg::mst_req_t                                     axim_req_o,
    input  od_axi_pkg::mst_rsp_t                                     axim_rsp_i,
    input  od_axi_pkg::slv_req_t                                     axis_req_i,
    output od_axi_pkg::slv_rsp_t                                     axis_rsp_o,
    input  od_apb_pkg::apb_req_t                                     apb_req_i,
    output od_apb_pkg::apb_rsp_t                                     apb_rsp_o,
    input  logic                 [OD_CFG_SENSOR_HUB.irq_sources-1:0] irq_i,
    output logic                                                     sleep_o,
    output logic                                                     halted_o,
    output logic                                                     bus_err_o,
    output od_retire_bundle_t                                        retire_o,
    output od_trace_port_t                                           trace_o,
    input  logic                                                     trace_ready_i
);
  od_dsp_top #(
      .Cfg(OD_CFG_SENSOR_HUB)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dbg_clk_i    (dbg_clk_i),
      .dbg_rst_ni   (dbg_rst_ni),
      .test_mode_i  (test_mode_i),
      .boot_addr_i  (boot_addr_i),
      .hart_id_i    (hart_id_i),
      .ecc_init_i   (ecc_init_i),
      .axim_req_o   (axim_req_o),
      .axim_rsp_i   (axim_rsp_i),
      .axis_req_i   (axis_req_i),
      .axis_rsp_o   (axis_rsp_o),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .irq_i        (irq_i),
      .sleep_o      (sleep_o),
      .halted_o     (halted_o),
      .bus_err_o    (bus_err_o),
      .retire_o     (retire_o),
      .trace_o      (trace_o),
      .trace_ready_i(trace_ready_i)
  );
endmodule
