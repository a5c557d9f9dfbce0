// od_biu_rd_formal_top: formal harness of the BIU read side. Every input is free (chosen by the
// solver in every cycle); the checker bound by od_biu_rd_bind.sv holds the model, the environment
// assumptions and the assertions. Outstanding sets axim_rd_outstanding of the npu-control
// configuration (od_biu.sby runs the shipped values 2 and 4 and the extremes 1 and 8).
module od_biu_rd_formal_top #(
    parameter int unsigned Outstanding = 4
) (
    // Clock and reset
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Fetch and load requests and responses
    input  od_pkg::od_line_req_t       line_req_i,
    output logic                       line_req_ready_o,
    output od_pkg::od_line_rsp_t       line_rsp_o,
    input  od_biu_pkg::od_biu_ld_req_t ld_req_i,
    output logic                       ld_gnt_o,
    output od_biu_pkg::od_biu_ld_rsp_t ld_rsp_o,
    // Debug reads (address and size of dbg_req_i; dbg_ask_i is the registered request)
    input  od_dbg_pkg::od_dbg_biu_req_t dbg_req_i,
    input  logic                        dbg_ask_i,
    output logic                        dbg_gnt_o,
    output od_dbg_pkg::od_dbg_biu_rsp_t dbg_rsp_o,
    // AXI4 read channels
    output od_axi_pkg::mst_req_t       axi_req_o,
    input  od_axi_pkg::mst_rsp_t       axi_rsp_i
);

  function automatic od_pkg::od_cfg_t cfg_with(int unsigned n);
    od_pkg::od_cfg_t c;
    c                     = od_pkg::OD_CFG_NPU_CONTROL;
    c.axim_rd_outstanding = n;
    return c;
  endfunction

  od_biu_rd #(
      .Cfg(cfg_with(Outstanding))
  ) u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .line_req_i      (line_req_i),
      .line_req_ready_o(line_req_ready_o),
      .line_rsp_o      (line_rsp_o),
      .ld_req_i        (ld_req_i),
      .ld_gnt_o        (ld_gnt_o),
      .ld_rsp_o        (ld_rsp_o),
      .dbg_req_i       (dbg_req_i),
      .dbg_ask_i       (dbg_ask_i),
      .dbg_gnt_o       (dbg_gnt_o),
      .dbg_rsp_o       (dbg_rsp_o),
      .axi_req_o       (axi_req_o),
      .axi_rsp_i       (axi_rsp_i)
  );

endmodule
