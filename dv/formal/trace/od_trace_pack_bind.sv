// od_trace_pack_bind: binds the packer's property checker into every od_trace_pack. Read by the
// SymbiYosys proof (od_trace_pack.sby, FORMAL defined) and by the top-level bench (dv/dv.mk),
// where the same properties run as concurrent assertions; there the tracked byte is a byte of
// every packet taken while none is tracked, its index the low bits of the fill.
bind od_trace_pack od_trace_pack_props #(
    .BufBytes($bits(buf_q) / 8),
    .FillW   ($bits(fill_q)),
    .PktBytes($bits(pkt_i.bytes) / 8),
    .LenW    ($bits(pkt_i.len))
) u_pack_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pkt_valid_i (pkt_valid_i),
    .pkt_ready_o (pkt_ready_o),
    .pkt_bytes_i (pkt_i.bytes),
    .pkt_len_i   (pkt_i.len),
    .pad_i       (pad_i),
    .word_valid_o(word_valid_o),
    .word_ready_i(word_ready_i),
    .word_o      (word_o),
    .empty_o     (empty_o),
    .buf_q       (buf_q),
    .fill_q      (fill_q),
    .pick_i      (1'b1),
    .pick_idx_i  (fill_q[3:0])
);
