// Sources of the od_axi_slave_ax proofs, in compilation order (names as copied by SymbiYosys)
od_pkg.sv
od_tcm_pkg.sv
od_axi_slave_pkg.sv
od_fifo.sv
od_axi_slave_ax.sv
od_axi_slave_ax_props.sv
od_axi_slave_ax_formal_top.sv
