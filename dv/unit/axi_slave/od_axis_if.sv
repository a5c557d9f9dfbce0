// od_axis_if: signals between the AXI-slave testbench classes and the devices under test: the
// AXI port, the core-class ports of the three arbiters, and the slave grants for measurement.
interface od_axis_if
  import od_axis_tb_types_pkg::*;
(
    input logic clk_i
);
  logic                          rst_ni;
  axi_req_t                      axi_req;
  axi_rsp_t                      axi_rsp;
  // Core-class requesters: ITCM fetch, X and Y DTCM loads (reads only)
  od_pkg::od_itcm_fetch_req_t    fetch_req;
  od_pkg::od_itcm_fetch_rsp_t    fetch_rsp;
  dtcm_req_t                     x_core_req;
  logic                          x_core_gnt;
  dtcm_rsp_t                     x_core_rsp;
  dtcm_req_t                     y_core_req;
  logic                          y_core_gnt;
  dtcm_rsp_t                     y_core_rsp;
  // Observed: slave grants per TCM and bank, forced slot
  logic      [NumTcm-1:0][NB-1:0] slv_gnt;
  logic      [NumTcm-1:0][NB-1:0] slv_we;
  logic                          force_slot;
endinterface
