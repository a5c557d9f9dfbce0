// Sources of the od_cdc_handshake proofs, in compilation order (names as copied by SymbiYosys)
od_sync.sv
od_cdc_handshake.sv
od_cdc_handshake_props.sv
od_cdc_handshake_formal_top.sv
