// od_tb_cfg_pkg: the design configuration the top-level test bench is built for, selected at
// build time: +define+OD_CFG_SENSOR for sensor-hub, npu-control otherwise.
package od_tb_cfg_pkg;
`ifdef OD_CFG_SENSOR
  localparam od_pkg::od_cfg_t TB_CFG = od_pkg::OD_CFG_SENSOR_HUB;
  localparam string TB_CFG_NAME = "sensor";
`else
  localparam od_pkg::od_cfg_t TB_CFG = od_pkg::OD_CFG_NPU_CONTROL;
  localparam string TB_CFG_NAME = "npu";
`endif
endpackage
