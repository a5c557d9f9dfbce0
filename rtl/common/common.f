rtl/common/od_sync.sv
rtl/common/od_rst_sync.sv
rtl/common/od_rst_both.sv
rtl/common/od_cdc_handshake.sv
rtl/common/od_rdc_handshake.sv
rtl/common/od_lzc.sv
rtl/common/od_csa_tree.sv
rtl/common/od_iter_ctrl.sv
rtl/common/od_arb_fixed.sv
rtl/common/od_arb_rr.sv
rtl/common/od_fifo.sv
rtl/common/od_clk_gate.sv
rtl/common/od_ram_pkg.sv
rtl/common/od_ram_1p.sv
rtl/common/od_ram_1r1w.sv
