rtl/tcm/od_ecc_enc.sv
rtl/tcm/od_ecc_dec.sv
rtl/tcm/od_tcm_bank.sv
rtl/tcm/od_tcm_ecc.sv
rtl/tcm/od_tcm_arb.sv
rtl/tcm/od_axi_slave_pkg.sv
rtl/tcm/od_axi_slave_ax.sv
rtl/tcm/od_axi_slave_burst.sv
rtl/tcm/od_axi_slave_port.sv
rtl/tcm/od_axi_slave_rd.sv
rtl/tcm/od_axi_slave_wr.sv
rtl/tcm/od_axi_slave.sv
