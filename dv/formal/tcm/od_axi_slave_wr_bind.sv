// od_axi_slave_wr_bind: binds the write-path property checker into every od_axi_slave_wr. Read
// by the SymbiYosys proof (od_axi_slave_path.sby, FORMAL defined) and by the top-level bench
// (dv/dv.mk), where the same properties run as concurrent assertions.
bind od_axi_slave_wr od_axi_slave_wr_props #(
    .NOut     (Cfg.axis_outstanding),
    .IdW      ($bits(axi_req_i.aw.id)),
    .WDepth   (od_axi_slave_pkg::W_DEPTH),
    .LaneDepth(od_axi_slave_pkg::WR_LANE_DEPTH),
    .NB       (NB)
) u_wr_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .aw_valid    (axi_req_i.aw_valid),
    .aw_ready    (axi_rsp_o.aw_ready),
    .aw_id       (axi_req_i.aw.id),
    .aw_len      (axi_req_i.aw.len),
    .w_valid     (axi_req_i.w_valid),
    .w_ready     (axi_rsp_o.w_ready),
    .b_valid     (axi_rsp_o.b_valid),
    .b_ready     (axi_req_i.b_ready),
    .b_id        (axi_rsp_o.b.id),
    .beat_go     (beat_go),
    .b_push      (b_push),
    .lane_push   (lane_push),
    .lane_valid_o(lane_valid_o),
    .lane_pop_i  (lane_pop_i)
);
