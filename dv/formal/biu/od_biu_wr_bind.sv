// od_biu_wr_bind: binds the write-side property checker into every od_biu_wr. Read by the
// SymbiYosys proof (od_biu.sby, FORMAL defined) and by the top-level bench (dv/dv.mk), where the
// same properties run as concurrent assertions. The checker takes the struct fields it needs as
// plain vectors, sized from the bound module. The proof chooses the tracked store freely (the
// checker replaces track_i by a free signal); the bench ties track_i high, which tracks the
// next store granted after each tracked one is answered.
bind od_biu_wr od_biu_wr_props #(
    .Cfg (Cfg),
    .AwW ($bits(axi_req_o.aw)),
    .WW  ($bits(axi_req_o.w)),
    .IdW ($bits(axi_rsp_i.b.id)),
    .StW ($bits(st_req_i)),
    .CntW(CntW),
    .PtrW(PtrW)
) u_wr_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .st_req_valid_i(st_req_i.valid),
    .st_req_addr_i (st_req_i.addr),
    .st_req_be_i   (st_req_i.be),
    .st_req_i      (st_req_i),
    .st_gnt_o      (st_gnt_o),
    .dbg_ask_i     (dbg_ask_i),
    .dbg_gnt_o     (dbg_gnt_o),
    .wr_idle_o     (wr_idle_o),
    .ld_addr_i     (ld_req_i.addr),
    .ld_size_i     (ld_req_i.size),
    .ld_overlap_o  (ld_overlap_o),
    .wr_err_o      (wr_err_o),
    .wr_err_addr_o (wr_err_addr_o),
    .aw_valid_o    (axi_req_o.aw_valid),
    .aw_ready_i    (axi_rsp_i.aw_ready),
    .aw_o          (axi_req_o.aw),
    .aw_id_o       (axi_req_o.aw.id),
    .w_valid_o     (axi_req_o.w_valid),
    .w_ready_i     (axi_rsp_i.w_ready),
    .w_o           (axi_req_o.w),
    .b_valid_i     (axi_rsp_i.b_valid),
    .b_ready_o     (axi_req_o.b_ready),
    .b_id_i        (axi_rsp_i.b.id),
    .b_err_i       (axi_rsp_i.b.resp[1]),
    .cnt_q         (cnt_q),
    .crd_q         (crd_q),
    .trk_valid_q   (trk_valid_q),
    .head_q        (head_q),
    .tail_q        (tail_q),
    .trk_addr_q    (trk_addr_q),
    .trk_be_q      (trk_be_q),
    .aw_fifo_cnt_i (u_aw_fifo.count_q),
    .w_fifo_cnt_i  (u_w_fifo.count_q),
    .track_i       (1'b1)
);
