// od_biu_if: signals between the BIU testbench classes and od_biu.
interface od_biu_if
  import od_biu_tb_types_pkg::*;
(
    input logic clk_i
);
  logic        rst_ni;
  // fetch line requests
  line_req_t   line_req;
  logic        line_req_ready;
  line_rsp_t   line_rsp;
  // data loads and stores
  ld_req_t     ld_req;
  logic        ld_gnt;
  ld_rsp_t     ld_rsp;
  logic        ld_overlap;
  st_req_t     st_req;
  logic        st_gnt;
  logic        wr_idle;
  // write errors
  logic        wr_err;
  logic [31:0] wr_err_addr;
  // debug memory accesses
  dbg_req_t    dbg_req;
  logic        dbg_gnt;
  dbg_rsp_t    dbg_rsp;
  // AXI4 master port
  axi_req_t    axi_req;
  axi_rsp_t    axi_rsp;
endinterface
