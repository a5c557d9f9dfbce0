// Sources of the AXI-slave read- and write-path proofs, in compilation order (names as copied by
// SymbiYosys)
od_pkg.sv
od_axi_pkg.sv
od_tcm_pkg.sv
od_axi_slave_pkg.sv
od_fifo.sv
od_axi_slave_ax.sv
od_axi_slave_burst.sv
od_axi_slave_rd.sv
od_axi_slave_wr.sv
od_axi_slave_ax_props.sv
od_axi_slave_ax_bind.sv
od_axi_slave_rd_props.sv
od_axi_slave_rd_bind.sv
od_axi_slave_wr_props.sv
od_axi_slave_wr_bind.sv
od_axi_slave_rd_formal_top.sv
od_axi_slave_wr_formal_top.sv
