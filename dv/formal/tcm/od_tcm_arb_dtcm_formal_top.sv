// od_tcm_arb_dtcm_formal_top: formal harness of od_tcm_arb for the X DTCM (core port of one read per bank; the fetch port tied off)
// with its two od_tcm_bank. Every requester input is free (chosen by the solver in every cycle),
// and so are the limit write and the starve_o of the other two arbiters (force_other_i): force_i
// is this arbiter's starve_o OR force_other_i, as od_dsp_top forms it. The checker bound by
// od_tcm_arb_bind.sv holds the model, the environment assumptions and the assertions.
// Sensor selects the configuration (TCM size).
module od_tcm_arb_dtcm_formal_top
  import od_tcm_pkg::*;
#(
    parameter bit Sensor = 1'b1,
    localparam od_pkg::od_cfg_t Cfg    = Sensor ? od_pkg::OD_CFG_SENSOR_HUB
                                                : od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned NB = TCM_NUM_BANKS
) (
    // Clock and reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Requesters
    input  od_dtcm_core_req_t                   core_req_i,
    output logic                                core_gnt_o,
    output od_dtcm_core_rsp_t                   core_rsp_o,
    input  od_pkg::od_itcm_fetch_req_t          fetch_req_i,
    output od_pkg::od_itcm_fetch_rsp_t          fetch_rsp_o,
    input  od_dtcm_req_t                        drain_req_i,
    input  logic                                drain_first_i,
    output logic                                drain_gnt_o,
    input  od_dtcm_req_t               [NB-1:0] slv_req_i,
    output logic                       [NB-1:0] slv_gnt_o,
    output od_dtcm_rsp_t               [NB-1:0] slv_rsp_o,
    input  od_dtcm_req_t                        dbg_req_i,
    output logic                                dbg_gnt_o,
    output od_dtcm_rsp_t                        dbg_rsp_o,
    // Forced slot and limit
    input  logic                                force_other_i,
    input  logic                                chk_en_free,
    output logic                                force_o,
    input  od_tcm_limit_wr_t                    limit_wr_i,
    output starve_cnt_t                         limit_o
);

  od_dtcm_req_t [NB-1:0] bank_req;
  logic         [NB-1:0] bank_busy;
  logic         [NB-1:0] scrub_hold;
  od_dtcm_rsp_t [NB-1:0] bank_rsp;
  logic                  starve;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  evt_conflict;
  logic                  evt_stolen;
  /* verilator lint_on UNUSEDSIGNAL */

  // ECC: the check enable is free (the solver chooses it in every cycle); no injection and no
  // initialization (the engine holds every request, which the bound does not cover)
  od_tcm_src_e [NB-1:0] bank_src;
  logic                 chk_en_i;
  assign chk_en_i = chk_en_free;

  od_tcm_arb #(
      .Cfg       (Cfg),
      .Tcm       (TCM_XDTCM),
      .req_t     (od_dtcm_req_t),
      .rsp_t     (od_dtcm_rsp_t),
      .core_req_t(od_dtcm_core_req_t),
      .core_rsp_t(od_dtcm_core_rsp_t)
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
      .bank_req_o    (bank_req),
      .bank_busy_i   (bank_busy),
      .scrub_hold_o  (scrub_hold),
      .bank_rsp_i    (bank_rsp),
      .starve_o      (starve),
      .force_i       (starve | force_other_i),
      .force_o       (force_o),
      .limit_wr_i    (limit_wr_i),
      .limit_o       (limit_o),
      .evt_conflict_o(evt_conflict),
      .evt_stolen_o  (evt_stolen),
      .bank_src_o    (bank_src),
      .hold_i        (1'b0)
  );

  for (genvar b = 0; b < NB; b++) begin : g_bank
    od_tcm_bank #(
        .Cfg  (Cfg),
        .Tcm  (TCM_XDTCM),
        .req_t(od_dtcm_req_t),
        .rsp_t(od_dtcm_rsp_t)
    ) u_bank (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i       (bank_req[b]),
        .src_i       (bank_src[b]),
        .busy_o      (bank_busy[b]),
        .scrub_hold_i(scrub_hold[b]),
        .rsp_o       (bank_rsp[b]),
        .chk_en_i    (chk_en_i),
        .inj_i       ('0),
        .inj_used_o  (),
        .init_start_i(1'b0),
        .boot_init_i (1'b0),
        .init_busy_o (),
        .evt_o       ()
    );
  end

endmodule
