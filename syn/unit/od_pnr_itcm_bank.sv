// od_pnr_itcm_bank: layout wrapper of one ITCM bank controller. make pnr lays out od_tcm_bank
// with its default parameters (an X DTCM bank); the ITCM instances of od_dsp_top have other
// parameters (64-bit lines, the ITCM macros) and are laid out through this wrapper, which adds
// no logic: every port is the bank controller's, connected by name.
module od_pnr_itcm_bank
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_SENSOR_HUB
) (
    input  logic                        clk_i,         // core clock
    input  logic                        rst_ni,        // asynchronous reset, active low
    input  od_tcm_pkg::od_itcm_req_t    req_i,         // arbiter's request of this bank
    input  od_tcm_pkg::od_tcm_src_e     src_i,         // its requester
    input  logic                        lb_hit_i,      // fetch loop-buffer hit: no RAM read
    output logic                        busy_o,        // merged word not yet written
    input  logic                        scrub_hold_i,  // a candidate is near: no scrub
    output od_tcm_pkg::od_itcm_rsp_t    rsp_o,         // read data
    input  logic                        chk_en_i,      // ECC check enable
    input  od_tcm_pkg::od_tcm_inj_t     inj_i,         // injection armed for this bank
    output logic                        inj_used_o,    // the injection was applied
    input  logic                        init_start_i,  // start the initialization engine
    input  logic                        boot_init_i,   // initialize after reset release
    output logic                        init_busy_o,   // the engine runs
    output od_tcm_pkg::od_tcm_ecc_evt_t evt_o          // errors seen this cycle
);
  od_tcm_bank #(
      .Cfg  (Cfg),
      .Tcm  (od_tcm_pkg::TCM_ITCM),
      .req_t(od_tcm_pkg::od_itcm_req_t),
      .rsp_t(od_tcm_pkg::od_itcm_rsp_t)
  ) u_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (req_i),
      .src_i       (src_i),
      .lb_hit_i    (lb_hit_i),
      .busy_o      (busy_o),
      .scrub_hold_i(scrub_hold_i),
      .rsp_o       (rsp_o),
      .chk_en_i    (chk_en_i),
      .inj_i       (inj_i),
      .inj_used_o  (inj_used_o),
      .init_start_i(init_start_i),
      .boot_init_i (boot_init_i),
      .init_busy_o (init_busy_o),
      .evt_o       (evt_o)
  );
endmodule
