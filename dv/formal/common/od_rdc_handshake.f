// Sources of the od_rdc_handshake proofs with the RTL synchronizer (names as copied by
// SymbiYosys)
od_sync.sv
od_rst_both.sv
od_rdc_handshake_env.sv
od_rdc_handshake.sv
od_rdc_handshake_props.sv
od_rdc_handshake_formal_top.sv
