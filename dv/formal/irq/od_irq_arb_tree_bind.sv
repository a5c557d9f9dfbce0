// od_irq_arb_tree_bind: binds od_irq_arb_tree_props into every od_irq_arb_tree. Read by the
// SymbiYosys proof (od_irq_arb_tree.sby, FORMAL defined) and by the top-level bench (dv/dv.mk),
// where the same properties run as concurrent assertions.
bind od_irq_arb_tree od_irq_arb_tree_props #(
    .Cfg(Cfg)
) u_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (req_i),
    .prio_i      (prio_i),
    .drop_i      (drop_i),
    .cand_valid_o(cand_valid_o),
    .cand_id_o   (cand_id_o),
    .cand_prio_o (cand_prio_o),
    .ga_valid_q  (ga_valid_q),
    .ga_idx_q    (ga_idx_q)
);
