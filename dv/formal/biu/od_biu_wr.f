// Sources of the BIU write-side proofs, in compilation order (names as copied by SymbiYosys)
od_pkg.sv
od_axi_pkg.sv
od_dbg_pkg.sv
od_biu_pkg.sv
od_fifo.sv
od_biu_wr.sv
od_biu_wr_props.sv
od_biu_wr_bind.sv
od_biu_wr_formal_top.sv
