// od_apb_if: the APB4 debug port of od_dsp_top as the APB agent sees it, on the debug clock.
// The agent drives the request after the falling edge of clk and samples on smp, a strobe that
// tb_top raises 0.25 ns before every rising edge of clk, so it sees exactly what that edge
// captures (PREADY, PRDATA and PSLVERR included, registered or not). rst_n is the debug-domain
// reset pin (dbg_rst_ni). tb_top packs the request into od_apb_pkg::apb_req_t and unpacks the
// response. The model-only bench (tb_ref_only) gets this file through od_tb_if.sv; the guard
// keeps one definition when the file list names it too.
`ifndef OD_APB_IF_SV
`define OD_APB_IF_SV
interface od_apb_if (
  // signals read and driven by the APB agent through a virtual interface
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk,    // debug clock (dbg_clk_i)
  input logic rst_n   // debug-domain reset pin, active low
  /* verilator lint_on UNUSEDSIGNAL */
);
  // request, driven by the agent (idle: PSEL and PENABLE low)
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0]  pstrb = '0;
  logic [2:0]  pprot = '0;
  // response, from the design
  // signals read and driven by the APB agent through a virtual interface
  /* verilator lint_off UNUSEDSIGNAL */
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  /* verilator lint_on UNUSEDSIGNAL */
  // sampling strobe (tb_top)
  // signals read and driven by the APB agent through a virtual interface
  /* verilator lint_off UNUSEDSIGNAL */
  logic        smp = 1'b0;
  /* verilator lint_on UNUSEDSIGNAL */
endinterface
`endif
