// od_dbg_apb_if: APB signals of the debug-unit testbench (debug clock domain).
interface od_dbg_apb_if (
    input logic clk  // debug clock
);
  od_apb_pkg::apb_req_t req;  // driven by od_dbg_apb_bfm
  od_apb_pkg::apb_rsp_t rsp;  // driven by the design
  logic                 rst_n;  // debug reset (raw), driven by the test
endinterface
