# Proof of od_rst_sync: asynchronous assertion, release on exactly the Stages-th edge, scan
# bypass, for several Stages. multiclock on models the asynchronous clear between clock edges.
# Run: sby -f od_rst_sync.sby (or dv/formal/run.sh for all proofs).
[tasks]
s2
s3
s4

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
s2: read_slang -D FORMAL -f od_rst_sync.f --top od_rst_sync_formal_top -G Stages=2
s3: read_slang -D FORMAL -f od_rst_sync.f --top od_rst_sync_formal_top -G Stages=3
s4: read_slang -D FORMAL -f od_rst_sync.f --top od_rst_sync_formal_top -G Stages=4
prep -top od_rst_sync_formal_top

[files]
od_rst_sync.f
../../../rtl/common/od_rst_sync.sv
od_rst_sync_props.sv
od_rst_sync_formal_top.sv
