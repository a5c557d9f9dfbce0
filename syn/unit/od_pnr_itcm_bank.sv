// od_pnr_itcm_bank: layout wrapper of one ITCM bank controller. make pnr lays out od_tcm_bank
// with its default parameters (an X DTCM bank); the ITCM instances of od_dsp_top have other
// parameters (64-bit lines, the ITCM macros) and are laid out through this wrapper, which adds
// no logic: every port is the bank controller's, connected by name.
module od_pnr_itcm_bank
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_SENSOR_HUB
) (
    input  logic                     clk_i,   // core clock
    input  logic                     rst_ni,  // asynchronous reset, active low
    input  od_tcm_pkg::od_itcm_req_t req_i,   // arbiter's request of this bank
    output logic                     busy_o,  // merged word not yet written
    output od_tcm_pkg::od_itcm_rsp_t rsp_o    // read data
);
  od_tcm_bank #(
      .Cfg  (Cfg),
      .Tcm  (od_tcm_pkg::TCM_ITCM),
      .req_t(od_tcm_pkg::od_itcm_req_t),
      .rsp_t(od_tcm_pkg::od_itcm_rsp_t)
  ) u_bank (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_i),
      .busy_o(busy_o),
      .rsp_o (rsp_o)
  );
endmodule
