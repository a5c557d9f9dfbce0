# Proof of od_cdc_handshake with two free clocks: no loss or duplicate, word value, source ready
# only with nothing in flight, word held through the transfer, dst_valid_o within SyncStages
# destination edges and src_ready_o within SyncStages source edges, for SyncStages 2 and 3.
# Run: sby -f od_cdc_handshake.sby (or dv/formal/run.sh for all proofs).
[tasks]
s2
s3

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
s2: read_slang -D FORMAL -f od_cdc_handshake.f --top od_cdc_handshake_formal_top -G SyncStages=2
s3: read_slang -D FORMAL -f od_cdc_handshake.f --top od_cdc_handshake_formal_top -G SyncStages=3
prep -top od_cdc_handshake_formal_top

[files]
od_cdc_handshake.f
../../../rtl/common/od_sync.sv
../../../rtl/common/od_cdc_handshake.sv
od_cdc_handshake_props.sv
od_cdc_handshake_formal_top.sv
