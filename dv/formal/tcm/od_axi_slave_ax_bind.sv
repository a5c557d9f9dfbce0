// od_axi_slave_ax_bind: binds the request-queue property checker into every od_axi_slave_ax
// (AR and AW queues of the AXI slave). Read by the SymbiYosys proofs of the read and write paths
// (od_axi_slave_path.sby, FORMAL defined), where the burst_done rule is asserted, and by the
// top-level bench (dv/dv.mk), where every property runs as a concurrent assertion.
bind od_axi_slave_ax od_axi_slave_ax_props #(
    .NOut      (Cfg.axis_outstanding),
    .IdW       ($bits(ax_id_i)),
    .AxW       ($bits(ax_i)),
    .Depth     (od_axi_slave_pkg::AX_DEPTH),
    .AssumeDone(1'b0)
) u_ax_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ax_valid_i  (ax_valid_i),
    .ax_ready_o  (ax_ready_o),
    .ax_id_i     (ax_id_i),
    .ax_i        (ax_i),
    .head_valid_o(head_valid_o),
    .head_ready_i(head_ready_i),
    .head_id_o   (head_id_o),
    .head_o      (head_o),
    .burst_done_i(burst_done_i)
);
