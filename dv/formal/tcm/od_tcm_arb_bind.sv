// od_tcm_arb_bind: binds the bank-arbiter property checker into every od_tcm_arb (ITCM, X and Y
// DTCM). Read by the SymbiYosys proof (od_tcm_arb.sby, FORMAL defined) and by the top-level bench
// (dv/dv.mk), where the same properties run as concurrent assertions. Requests are passed as
// plain vectors, sized from the bound arbiter.
bind od_tcm_arb od_tcm_arb_props #(
    .ReqW   (ReqW),
    .BeW    (BeW),
    .CoreN  (CoreN),
    .BankBit(BankBit),
    .Bytes  (Bytes),
    .IsItcm (IsItcm),
    .LineW  ($bits(fetch_req_i.addr)),
    .LimW   ($bits(limit_o)),
    .NB     (NB)
) u_arb_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .core_req_i   (core_req_i),
    .core_gnt_o   (core_gnt_o),
    .fetch_req    (fetch_req_i.req),
    .fetch_addr   (fetch_req_i.addr),
    .fetch_pair   (fetch_req_i.pair),
    .fetch_addr2  (fetch_req_i.addr2),
    .fetch_gnt    (fetch_rsp_o.gnt),
    .drain_req_i  (drain_req_i),
    .drain_first_i(drain_first_i),
    .drain_gnt_o  (drain_gnt_o),
    .slv_req_i    (slv_req_i),
    .slv_gnt_o    (slv_gnt_o),
    .dbg_req_i    (dbg_req_i),
    .dbg_gnt_o    (dbg_gnt_o),
    .starve_o     (starve_o),
    .force_i      (force_i),
    .force_o      (force_o),
    .limit_we     (limit_wr_i.we),
    .limit_o      (limit_o),
    .hold_i       (hold_i),
    .arb_wait_q   (wait_q),
    .arb_dwait_q  (dwait_q),
    .arb_s_need   (s_need),
    .arb_g_need   (g_need),
    .arb_dbg_q    (dbg_arb)
);
