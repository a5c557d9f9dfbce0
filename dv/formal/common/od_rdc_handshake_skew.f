// Sources of the od_rdc_handshake proofs with the synchronizer model of one cycle of sampling
// uncertainty per bit (od_sync_skew.sv in place of the RTL od_sync)
od_sync_skew.sv
od_rst_both.sv
od_rdc_handshake_env.sv
od_rdc_handshake.sv
od_rdc_handshake_props.sv
od_rdc_handshake_formal_top.sv
