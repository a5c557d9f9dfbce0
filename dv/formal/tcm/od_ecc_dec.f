// Sources of the od_ecc_dec proof, in compilation order (names as copied by SymbiYosys)
od_pkg.sv
od_tcm_pkg.sv
od_ecc_enc.sv
od_ecc_dec.sv
od_ecc_dec_props.sv
od_ecc_dec_formal_top.sv
