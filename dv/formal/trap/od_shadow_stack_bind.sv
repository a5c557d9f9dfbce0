// od_shadow_stack_bind: binds the shadow-stack property checker into every od_shadow_stack.
// Read by the SymbiYosys proof (od_shadow_stack.sby, FORMAL defined) and by the top-level bench
// (dv/dv.mk), where the same properties run as concurrent assertions.
bind od_shadow_stack od_shadow_stack_props #(
    .Depth(Cfg.shadow_depth),
    .CntW ($bits(count_o)),
    .SplW ($bits(spilled_o)),
    .WordW($bits(win_rdata_o))
) u_ss_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .pop_i      (pop_i),
    .upd_id_i   (upd_id_i),
    .spill_i    (spill_i),
    .fill_i     (fill_i),
    .win_rdata_o(win_rdata_o),
    .empty_o    (empty_o),
    .full_o     (full_o),
    .count_o    (count_o),
    .spilled_o  (spilled_o)
);
