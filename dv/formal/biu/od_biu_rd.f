// Sources of the BIU read-side proofs, in compilation order (names as copied by SymbiYosys)
od_pkg.sv
od_axi_pkg.sv
od_dbg_pkg.sv
od_biu_pkg.sv
od_fifo.sv
od_biu_rd.sv
od_biu_rd_props.sv
od_biu_rd_bind.sv
od_biu_rd_formal_top.sv
