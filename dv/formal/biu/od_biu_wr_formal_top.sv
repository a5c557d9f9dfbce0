// od_biu_wr_formal_top: formal harness of the BIU write side. Every input is free (chosen by the
// solver in every cycle); the checker bound by od_biu_wr_bind.sv holds the model, the environment
// assumptions and the assertions. Outstanding sets axim_wr_outstanding of the npu-control
// configuration (od_biu.sby runs the shipped values 2 and 4 and the extremes 1 and 8).
module od_biu_wr_formal_top #(
    parameter int unsigned Outstanding = 4
) (
    // Clock and reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Stores, load overlap lookup, write errors
    input  od_biu_pkg::od_biu_st_req_t        st_req_i,
    output logic                              st_gnt_o,
    output logic                              wr_idle_o,
    input  od_biu_pkg::od_biu_ld_req_t        ld_req_i,
    output logic                              ld_overlap_o,
    output logic                              wr_err_o,
    output logic                       [31:0] wr_err_addr_o,
    // Debug writes (payload of dbg_req_i; dbg_ask_i is the registered request)
    input  od_dbg_pkg::od_dbg_biu_req_t       dbg_req_i,
    input  logic                              dbg_ask_i,
    output logic                              dbg_gnt_o,
    output od_dbg_pkg::od_dbg_biu_rsp_t       dbg_rsp_o,
    // AXI4 write channels
    output od_axi_pkg::mst_req_t              axi_req_o,
    input  od_axi_pkg::mst_rsp_t              axi_rsp_i
);

  function automatic od_pkg::od_cfg_t cfg_with(int unsigned n);
    od_pkg::od_cfg_t c;
    c                     = od_pkg::OD_CFG_NPU_CONTROL;
    c.axim_wr_outstanding = n;
    return c;
  endfunction

  od_biu_wr #(
      .Cfg(cfg_with(Outstanding))
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .st_req_i     (st_req_i),
      .st_gnt_o     (st_gnt_o),
      .dbg_req_i    (dbg_req_i),
      .dbg_ask_i    (dbg_ask_i),
      .dbg_gnt_o    (dbg_gnt_o),
      .dbg_rsp_o    (dbg_rsp_o),
      .wr_idle_o    (wr_idle_o),
      .ld_req_i     (ld_req_i),
      .ld_overlap_o (ld_overlap_o),
      .wr_err_o     (wr_err_o),
      .wr_err_addr_o(wr_err_addr_o),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (axi_rsp_i)
  );

endmodule
