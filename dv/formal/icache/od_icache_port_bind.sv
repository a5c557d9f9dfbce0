// od_icache_port_bind: binds the fetch-port sharer's property checker into every od_icache_port.
// Read by the SymbiYosys proof (od_icache_port.sby, FORMAL defined) and by the top-level bench
// (dv/dv.mk), where the same properties run as concurrent assertions; there a read is tracked
// whenever none is. The checker takes the struct fields it needs as plain vectors.
bind od_icache_port od_icache_port_props #(
    .Cfg  (Cfg),
    .AddrW($bits(unc_req_i.addr)),
    .RspW ($bits(biu_rsp_i)),
    .BeatW(BeatW)
) u_port_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .unc_valid_i (unc_req_i.valid),
    .unc_addr_i  (unc_req_i.addr),
    .unc_burst_i (unc_req_i.burst),
    .unc_ready_o (unc_ready_o),
    .unc_rsp_o   (unc_rsp_o),
    .fill_valid_i(fill_req_i.valid),
    .fill_addr_i (fill_req_i.addr),
    .fill_burst_i(fill_req_i.burst),
    .fill_ready_o(fill_ready_o),
    .fill_rsp_o  (fill_rsp_o),
    .biu_valid_o (biu_req_o.valid),
    .biu_addr_o  (biu_req_o.addr),
    .biu_burst_o (biu_req_o.burst),
    .biu_ready_i (biu_ready_i),
    .biu_rsp_i   (biu_rsp_i),
    .own_fill_q  (own_fill_q),
    .beats_q     (beats_q),
    .pick_i      (1'b1)
);
