// Sources of the od_rst_both proofs, in compilation order (names as copied by SymbiYosys)
od_rst_both.sv
od_rst_both_props.sv
od_rst_both_formal_top.sv
