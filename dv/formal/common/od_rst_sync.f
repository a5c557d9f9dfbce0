// Sources of the od_rst_sync proofs, in compilation order (names as copied by SymbiYosys)
od_rst_sync.sv
od_rst_sync_props.sv
od_rst_sync_formal_top.sv
