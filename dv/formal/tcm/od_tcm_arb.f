// Sources of the od_tcm_arb proofs, in compilation order (names as copied by SymbiYosys)
od_pkg.sv
od_tcm_pkg.sv
od_ram_pkg.sv
od_ram_1p_free.sv
od_ecc_enc.sv
od_ecc_dec.sv
od_tcm_bank.sv
od_tcm_arb.sv
od_tcm_arb_props.sv
od_tcm_arb_bind.sv
od_tcm_arb_formal_harness.sv
od_tcm_arb_formal_top.sv
