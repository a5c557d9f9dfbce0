// od_tcm_arb_formal_top: formal top of the TCM bank arbiter (od_tcm_arb) with its two banks:
// od_tcm_arb_formal_harness for the X DTCM (Itcm = 0: a core port of one read per bank, the
// fetch port unused) or the ITCM (Itcm = 1: the data-side core read and the fetch port with
// pairs), with that TCM's request and response types. Sensor selects the configuration (TCM
// size). Every input is free; the checker bound into od_tcm_arb assumes reset in the first cycle.
module od_tcm_arb_formal_top
  import od_tcm_pkg::*;
#(
    parameter bit Sensor = 1'b1,
    parameter bit Itcm = 1'b0,
    localparam int unsigned FreeW = 640
) (
    input logic             clk_i,   // clock
    input logic             rst_ni,  // reset
    input logic [FreeW-1:0] free_i   // requesters, limit write, forced slots of the others
);

  if (Itcm) begin : g_itcm
    od_tcm_arb_formal_harness #(
        .Sensor    (Sensor),
        .Tcm       (TCM_ITCM),
        .req_t     (od_itcm_req_t),
        .rsp_t     (od_itcm_rsp_t),
        .core_req_t(od_itcm_req_t),
        .core_rsp_t(od_itcm_rsp_t),
        .FreeW     (FreeW)
    ) u_harness (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .free_i(free_i)
    );
  end else begin : g_dtcm
    od_tcm_arb_formal_harness #(
        .Sensor    (Sensor),
        .Tcm       (TCM_XDTCM),
        .req_t     (od_dtcm_req_t),
        .rsp_t     (od_dtcm_rsp_t),
        .core_req_t(od_dtcm_core_req_t),
        .core_rsp_t(od_dtcm_core_rsp_t),
        .FreeW     (FreeW)
    ) u_harness (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .free_i(free_i)
    );
  end

endmodule
