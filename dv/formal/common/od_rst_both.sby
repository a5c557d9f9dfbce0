# Proof of od_rst_both: asserted once both inputs were low
# at Stages edges in a row, released once either was high at Stages edges in a row, the output
# the request as sampled at the Stages-th last edge, bypass in test mode, for Stages 2 and 3.
# multiclock on lets the inputs change between clock edges.
# Run: sby -f od_rst_both.sby (or dv/formal/run.sh for all proofs).
[tasks]
s2
s3

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
s2: read_slang -D FORMAL -f od_rst_both.f --top od_rst_both_formal_top -G Stages=2
s3: read_slang -D FORMAL -f od_rst_both.f --top od_rst_both_formal_top -G Stages=3
prep -top od_rst_both_formal_top

[files]
od_rst_both.f
../../../rtl/common/od_rst_both.sv
od_rst_both_props.sv
od_rst_both_formal_top.sv
