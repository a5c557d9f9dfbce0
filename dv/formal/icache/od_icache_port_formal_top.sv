// od_icache_port_formal_top: formal harness of od_icache_port. Every input is free (chosen by the
// solver in every cycle); the checker bound by od_icache_port_bind.sv holds the model, the
// environment assumptions and the assertions. Outstanding sets axim_rd_outstanding of the
// npu-control configuration (od_icache_port.sby runs the shipped values 2 and 4 and the extremes
// 1 and 8).
module od_icache_port_formal_top #(
    parameter int unsigned Outstanding = 4
) (
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Fetch's uncached line reads
    input  od_pkg::od_line_req_t unc_req_i,
    output logic                 unc_ready_o,
    output od_pkg::od_line_rsp_t unc_rsp_o,
    // The cache's fill port
    input  od_pkg::od_line_req_t fill_req_i,
    output logic                 fill_ready_o,
    output od_pkg::od_line_rsp_t fill_rsp_o,
    // BIU fetch port
    output od_pkg::od_line_req_t biu_req_o,
    input  logic                 biu_ready_i,
    input  od_pkg::od_line_rsp_t biu_rsp_i
);

  function automatic od_pkg::od_cfg_t cfg_with(int unsigned n);
    od_pkg::od_cfg_t c;
    c                     = od_pkg::OD_CFG_NPU_CONTROL;
    c.axim_rd_outstanding = n;
    return c;
  endfunction

  od_icache_port #(
      .Cfg(cfg_with(Outstanding))
  ) u_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .unc_req_i   (unc_req_i),
      .unc_ready_o (unc_ready_o),
      .unc_rsp_o   (unc_rsp_o),
      .fill_req_i  (fill_req_i),
      .fill_ready_o(fill_ready_o),
      .fill_rsp_o  (fill_rsp_o),
      .biu_req_o   (biu_req_o),
      .biu_ready_i (biu_ready_i),
      .biu_rsp_i   (biu_rsp_i)
  );

endmodule
