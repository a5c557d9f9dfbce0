// od_biu_rd_bind: binds the read-side property checker into every od_biu_rd. Read by the
// SymbiYosys proof (od_biu.sby, FORMAL defined) and by the top-level bench (dv/dv.mk), where the
// same properties run as concurrent assertions. The checker takes the struct fields it needs as
// plain vectors, sized from the bound module.
bind od_biu_rd od_biu_rd_props #(
    .Cfg (Cfg),
    .ArW ($bits(axi_req_o.ar)),
    .IdW ($bits(axi_req_o.ar.id)),
    .LdW ($bits(ld_req_i)),
    .CntW(CntW)
) u_rd_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .line_req_ready_o(line_req_ready_o),
    .ld_req_valid_i  (ld_req_i.valid),
    .ld_req_i        (ld_req_i),
    .ld_gnt_o        (ld_gnt_o),
    .ld_rsp_valid_o  (ld_rsp_o.valid),
    .dbg_gnt_o       (dbg_gnt_o),
    .ar_valid_o      (axi_req_o.ar_valid),
    .ar_ready_i      (axi_rsp_i.ar_ready),
    .ar_o            (axi_req_o.ar),
    .ar_id_o         (axi_req_o.ar.id),
    .r_valid_i       (axi_rsp_i.r_valid),
    .r_ready_o       (axi_req_o.r_ready),
    .r_id_i          (axi_rsp_i.r.id),
    .r_last_i        (axi_rsp_i.r.last),
    .rd_cnt_q        (rd_cnt_q),
    .ld_busy_q       (ld_busy_q),
    .push            (push)
);
