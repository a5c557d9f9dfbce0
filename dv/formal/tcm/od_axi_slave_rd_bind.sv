// od_axi_slave_rd_bind: binds the read-path property checker into every od_axi_slave_rd. Read by
// the SymbiYosys proof (od_axi_slave_path.sby, FORMAL defined) and by the top-level bench
// (dv/dv.mk), where the same properties run as concurrent assertions.
bind od_axi_slave_rd od_axi_slave_rd_props #(
    .NOut (Cfg.axis_outstanding),
    .IdW  ($bits(axi_req_i.ar.id)),
    .Depth(od_axi_slave_pkg::RD_DEPTH),
    .NB   (NB)
) u_rd_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ar_valid     (axi_req_i.ar_valid),
    .ar_ready     (axi_rsp_o.ar_ready),
    .ar_id        (axi_req_i.ar.id),
    .ar_len       (axi_req_i.ar.len),
    .r_valid      (axi_rsp_o.r_valid),
    .r_ready      (axi_req_i.r_ready),
    .r_id         (axi_rsp_o.r.id),
    .r_resp       (axi_rsp_o.r.resp),
    .r_last       (axi_rsp_o.r.last),
    .beat_go      (beat_go),
    .lane_push    (lane_push),
    .lane_valid_o (lane_valid_o),
    .lane_pop_i   (lane_pop_i),
    .lane_rvalid_i(lane_rvalid_i),
    .data_pop     (data_pop),
    .data_err     (data_err)
);
