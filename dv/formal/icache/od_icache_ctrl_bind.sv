// od_icache_ctrl_bind: binds the request-queue property checker into every od_icache_ctrl. Read
// by the SymbiYosys proof (od_icache_ctrl.sby, FORMAL defined) and by the top-level bench
// (dv/dv.mk), where the same properties run as concurrent assertions; there a request is tracked
// whenever none is. The checker takes the struct fields it needs as plain vectors.
bind od_icache_ctrl od_icache_ctrl_props #(
    .Depth(Depth),
    .PtrW (PtrW),
    .CntW (CntW),
    .AddrW($bits(req_i.addr))
) u_queue_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_i.valid),
    .req_addr_i (req_i.addr),
    .req_pair_i (req_i.pair),
    .kill_i     (kill_i),
    .rsp_valid_o(rsp_o.valid),
    .q_addr_q   (q_addr_q),
    .q_pair_q   (q_pair_q),
    .head_q     (head_q),
    .cnt_q      (cnt_q),
    .pick_i     (1'b1)
);
