// od_rst_sync_bind: binds od_rst_sync_props into every od_rst_sync of the top-level bench
// (dv/dv.mk), where its properties run as concurrent assertions.
bind od_rst_sync od_rst_sync_props #(
    .Stages(Stages)
) u_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(test_mode_i),
    .rst_no     (rst_no)
);
