// od_pnr_itcm_arb: layout wrapper of the ITCM arbiter. make pnr lays out od_tcm_arb with its
// default parameters (the X DTCM arbiter); the ITCM arbiter of od_dsp_top has other parameters
// (the fetch port, 64-bit lines) and is laid out through this wrapper, which adds no logic: every
// port is the arbiter's, connected by name.
module od_pnr_itcm_arb
  import od_pkg::*;
  import od_tcm_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_SENSOR_HUB,
    localparam int unsigned     NB  = od_tcm_pkg::TCM_NUM_BANKS
) (
    input  logic                        clk_i,           // core clock
    input  logic                        rst_ni,          // asynchronous reset, active low
    input  od_itcm_req_t                core_req_i,      // core data access
    output logic                        core_gnt_o,      // accepted
    output od_itcm_rsp_t                core_rsp_o,      // read data
    input  od_itcm_fetch_req_t          fetch_req_i,     // line request in F1
    output od_itcm_fetch_rsp_t          fetch_rsp_o,     // grant and lines
    input  od_itcm_req_t                drain_req_i,     // store-buffer head
    input  logic                        drain_first_i,   // store buffer full
    output logic                        drain_gnt_o,     // drain accepted
    input  od_itcm_req_t       [NB-1:0] slv_req_i,       // AXI slave request per bank
    output logic               [NB-1:0] slv_gnt_o,       // accepted
    output od_itcm_rsp_t       [NB-1:0] slv_rsp_o,       // read data
    input  od_itcm_req_t                dbg_req_i,       // debug request
    output logic                        dbg_gnt_o,       // accepted
    output od_itcm_rsp_t                dbg_rsp_o,       // read data
    output od_itcm_req_t       [NB-1:0] bank_req_o,      // selected request per bank
    output od_tcm_src_e        [NB-1:0] bank_src_o,      // its requester
    output logic               [NB-1:0] bank_lb_hit_o,   // fetch loop-buffer hit: no RAM read
    input  logic               [NB-1:0] bank_busy_i,     // merged word not yet written
    input  od_itcm_rsp_t       [NB-1:0] bank_rsp_i,      // bank read data
    output logic               [NB-1:0] scrub_hold_o,    // a candidate is near: no scrub
    input  logic                        hold_i,          // initialization: grant nothing
    output logic                        starve_o,        // a slave request reached its limit
    input  logic                        force_i,         // OR of the arbiters' starve_o
    output logic                        force_o,         // forced slot this cycle
    input  od_tcm_limit_wr_t            limit_wr_i,      // write of the limit
    output starve_cnt_t                 limit_o,         // current limit
    output logic                        evt_conflict_o,  // a request was refused
    output logic                        evt_stolen_o     // forced slot this cycle
);
  od_tcm_arb #(
      .Cfg  (Cfg),
      .Tcm  (TCM_ITCM),
      .req_t(od_itcm_req_t),
      .rsp_t(od_itcm_rsp_t)
  ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .core_req_i    (core_req_i),
      .core_gnt_o    (core_gnt_o),
      .core_rsp_o    (core_rsp_o),
      .fetch_req_i   (fetch_req_i),
      .fetch_rsp_o   (fetch_rsp_o),
      .drain_req_i   (drain_req_i),
      .drain_first_i (drain_first_i),
      .drain_gnt_o   (drain_gnt_o),
      .slv_req_i     (slv_req_i),
      .slv_gnt_o     (slv_gnt_o),
      .slv_rsp_o     (slv_rsp_o),
      .dbg_req_i     (dbg_req_i),
      .dbg_gnt_o     (dbg_gnt_o),
      .dbg_rsp_o     (dbg_rsp_o),
      .bank_req_o    (bank_req_o),
      .bank_src_o    (bank_src_o),
      .bank_lb_hit_o (bank_lb_hit_o),
      .bank_busy_i   (bank_busy_i),
      .bank_rsp_i    (bank_rsp_i),
      .scrub_hold_o  (scrub_hold_o),
      .hold_i        (hold_i),
      .starve_o      (starve_o),
      .force_i       (force_i),
      .force_o       (force_o),
      .limit_wr_i    (limit_wr_i),
      .limit_o       (limit_o),
      .evt_conflict_o(evt_conflict_o),
      .evt_stolen_o  (evt_stolen_o)
  );
endmodule
