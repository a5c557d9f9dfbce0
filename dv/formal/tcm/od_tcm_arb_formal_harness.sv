// od_tcm_arb_formal_harness: od_tcm_arb with its two od_tcm_bank for one TCM (Tcm, with its
// request and response types), instantiated by od_tcm_arb_formal_top. Every requester input is
// a slice of free_i (a free input: chosen by the solver in every cycle), and so are the limit
// write, the banks' ECC check enable and the starve_o of the other two arbiters (force_other):
// force_i is this arbiter's starve_o OR force_other, as od_dsp_top forms it. The checker bound by
// od_tcm_arb_bind.sv holds the model, the environment assumptions and the assertions. No ECC
// injection and no initialization (the engine holds every request, which the bound does not
// cover). The bits of free_i above the requesters' are not read.
module od_tcm_arb_formal_harness
  import od_tcm_pkg::*;
#(
    parameter bit Sensor = 1'b1,
    parameter od_tcm_e Tcm = TCM_XDTCM,
    parameter type req_t = od_dtcm_req_t,
    parameter type rsp_t = od_dtcm_rsp_t,
    parameter type core_req_t = od_dtcm_core_req_t,
    parameter type core_rsp_t = od_dtcm_core_rsp_t,
    parameter int unsigned FreeW = 640,  // bits of free_i
    localparam od_pkg::od_cfg_t Cfg = Sensor ? od_pkg::OD_CFG_SENSOR_HUB
                                             : od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned NB = TCM_NUM_BANKS
) (
    input logic             clk_i,  // clock
    input logic             rst_ni, // reset (free; the checker assumes it in the first cycle)
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [FreeW-1:0] free_i  // requesters, limit write, forced slots of the others
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned UsedW = $bits(core_req_t) + $bits(od_pkg::od_itcm_fetch_req_t) +
      (NB + 2) * $bits(req_t) + 3 + $bits(od_tcm_limit_wr_t);

  if (UsedW > FreeW) begin : g_check_free
    $error("od_tcm_arb_formal_harness: free_i narrower than the requesters");
  end

  // Free requesters, limit write and forced slots of the other arbiters
  core_req_t                          core_req;
  od_pkg::od_itcm_fetch_req_t         fetch_req;
  req_t                               drain_req;
  logic                               drain_first;
  req_t                      [NB-1:0] slv_req;
  req_t                               dbg_req;
  logic                               force_other;
  logic                               chk_en;
  od_tcm_limit_wr_t                   limit_wr;

  assign {core_req, fetch_req, drain_req, drain_first, slv_req, dbg_req, force_other, chk_en,
          limit_wr} = free_i[UsedW-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  logic                       core_gnt;
  core_rsp_t                  core_rsp;
  od_pkg::od_itcm_fetch_rsp_t fetch_rsp;
  logic                       drain_gnt;
  logic              [NB-1:0] slv_gnt;
  rsp_t              [NB-1:0] slv_rsp;
  logic                       dbg_gnt;
  rsp_t                       dbg_rsp;
  logic                       force_q;
  starve_cnt_t                limit;
  logic                       evt_conflict;
  logic                       evt_stolen;
  /* verilator lint_on UNUSEDSIGNAL */
  req_t              [NB-1:0] bank_req;
  logic              [NB-1:0] bank_busy;
  logic              [NB-1:0] scrub_hold;
  logic              [NB-1:0] bank_lb_hit;  // fetch loop-buffer hit: the bank reads no RAM
  rsp_t              [NB-1:0] bank_rsp;
  od_tcm_src_e       [NB-1:0] bank_src;
  logic                       starve;

  od_tcm_arb #(
      .Cfg       (Cfg),
      .Tcm       (Tcm),
      .req_t     (req_t),
      .rsp_t     (rsp_t),
      .core_req_t(core_req_t),
      .core_rsp_t(core_rsp_t)
  ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .core_req_i    (core_req),
      .core_gnt_o    (core_gnt),
      .core_rsp_o    (core_rsp),
      .fetch_req_i   (fetch_req),
      .fetch_rsp_o   (fetch_rsp),
      .drain_req_i   (drain_req),
      .drain_first_i (drain_first),
      .drain_gnt_o   (drain_gnt),
      .slv_req_i     (slv_req),
      .slv_gnt_o     (slv_gnt),
      .slv_rsp_o     (slv_rsp),
      .dbg_req_i     (dbg_req),
      .dbg_gnt_o     (dbg_gnt),
      .dbg_rsp_o     (dbg_rsp),
      .bank_req_o    (bank_req),
      .bank_busy_i   (bank_busy),
      .scrub_hold_o  (scrub_hold),
      .bank_rsp_i    (bank_rsp),
      .starve_o      (starve),
      .force_i       (starve | force_other),
      .force_o       (force_q),
      .limit_wr_i    (limit_wr),
      .limit_o       (limit),
      .evt_conflict_o(evt_conflict),
      .evt_stolen_o  (evt_stolen),
      .bank_src_o    (bank_src),
      .bank_lb_hit_o (bank_lb_hit),
      .hold_i        (1'b0)
  );

  for (genvar b = 0; b < NB; b++) begin : g_bank
    od_tcm_bank #(
        .Cfg  (Cfg),
        .Tcm  (Tcm),
        .req_t(req_t),
        .rsp_t(rsp_t)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_i       (bank_req[b]),
        .src_i       (bank_src[b]),
        .lb_hit_i    (bank_lb_hit[b]),
        .busy_o      (bank_busy[b]),
        .scrub_hold_i(scrub_hold[b]),
        .rsp_o       (bank_rsp[b]),
        .chk_en_i    (chk_en),
        .inj_i       ('0),
        .inj_used_o  (),
        .init_start_i(1'b0),
        .boot_init_i (1'b0),
        .init_busy_o (),
        .evt_o       ()
    );
  end

endmodule
