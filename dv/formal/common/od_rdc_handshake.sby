# Proof of od_rdc_handshake between two independent resets of one clock: Gray order of start
# and tag, request word held while presented, take only from the settled state, of a started
# request with its word and at most once per start, answer and its tag held while no request is
# answered, no done flag during the requester reset, an end with the answer only after the
# responder answered the current request, with that answer. Tasks: sync (the RTL od_sync) and
# skew (od_sync_skew.sv: every synchronized bit may arrive one cycle late); live_sync and
# live_skew add the bounded response (a responder always ready that answers at once ends every
# request within 16 cycles, whatever the resets do). Both resets free, asserted within a cycle
# and released at an edge (async2sync).
# Run: sby -f od_rdc_handshake.sby (or dv/formal/run.sh for all proofs).
[tasks]
sync
skew
live_sync
live_skew

[options]
mode prove

[engines]
abc pdr

[script]
sync: read_slang -D FORMAL -f od_rdc_handshake.f --top od_rdc_handshake_formal_top
skew: read_slang -D FORMAL -f od_rdc_handshake_skew.f --top od_rdc_handshake_formal_top
live_sync: read_slang -D FORMAL -D OD_FORMAL_LIVE -f od_rdc_handshake.f --top od_rdc_handshake_formal_top
live_skew: read_slang -D FORMAL -D OD_FORMAL_LIVE -f od_rdc_handshake_skew.f --top od_rdc_handshake_formal_top
prep -top od_rdc_handshake_formal_top

[files]
od_rdc_handshake.f
od_rdc_handshake_skew.f
od_sync_skew.sv
../../../rtl/common/od_sync.sv
../../../rtl/common/od_rst_both.sv
../../../rtl/common/od_rdc_handshake.sv
od_rdc_handshake_props.sv
od_rdc_handshake_env.sv
od_rdc_handshake_formal_top.sv
