// od_tb_if: the signals the class-based environment sees: clocks, resets, reset-sampled inputs,
// the retire bundle and the status outputs of od_dsp_top; the two AXI4 ports with the
// sampling strobe of the bus agents; and an observation of the Y DTCM bank arbiter.
// The model-only bench (tb_ref_only) compiles this interface without the design's files: it
// then takes od_axi_pkg (the structs of the AXI ports) from here. The full bench has compiled
// od_axi_pkg with the design already (its typedef header defines OD_AXI_TYPEDEF_SVH).
`ifndef OD_AXI_TYPEDEF_SVH
`include "od_axi_pkg.sv"
`endif

interface od_tb_if (
  input logic clk,
  input logic dbg_clk
);
  logic                      rst_n = 1'b0;       // low from time 0 (power-up reset)
  logic                      dbg_rst_n = 1'b0;
  logic [31:0]               boot_addr;
  logic [31:0]               hart_id;
  od_pkg::od_retire_bundle_t retire;
  logic                      sleep;
  logic                      halted;
  logic                      bus_err;

  // AXI4 slave port of the design: requests driven by the AXI master agent (idle until it
  // drives them), responses from the design
  od_axi_pkg::slv_req_t      axis_req = '0;
  od_axi_pkg::slv_rsp_t      axis_rsp;
  // AXI4 master port of the design: requests from the design, responses driven by the AXI
  // slave agent (idle until it drives them)
  od_axi_pkg::mst_req_t      axim_req;
  od_axi_pkg::mst_rsp_t      axim_rsp = '0;
  // Bus-agent timing: agents drive after the falling clock edge and sample on the rising edge
  // of smp, which comes shortly before every rising clock edge (tb_top), so that they see the
  // values that edge captures, combinational responses included
  logic                      smp;

  // Y DTCM arbiter observation (doc/tcm.rst ports of od_tcm_arb): the core request (valid and
  // byte offset) and grant, the AXI-slave request and grant per bank, bank busy (held partial
  // write) and the forced slot. Read only; for the bank-conflict cover points and the
  // starvation bound.
  logic                      y_core_valid;
  logic [31:0]               y_core_addr;
  logic                      y_core_gnt;
  logic [1:0]                y_slv_valid;
  logic [1:0]                y_slv_gnt;
  logic [1:0]                y_busy;
  logic                      y_force;
endinterface
