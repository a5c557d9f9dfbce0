// od_cdc_handshake_bind: binds od_cdc_handshake_props into every od_cdc_handshake of the
// top-level bench (dv/dv.mk), where its properties run as concurrent assertions.
bind od_cdc_handshake od_cdc_handshake_props #(
    .DataW     ($bits(T)),
    .SyncStages(SyncStages)
) u_props (
    .clk_src_i  (clk_src_i),
    .rst_src_ni (rst_src_ni),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready_o),
    .src_data_i (src_data_i),
    .clk_dst_i  (clk_dst_i),
    .rst_dst_ni (rst_dst_ni),
    .dst_valid_o(dst_valid_o),
    .dst_ready_i(dst_ready_i),
    .dst_data_o (dst_data_o)
);
