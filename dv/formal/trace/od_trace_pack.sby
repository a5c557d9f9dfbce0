# Proof of the trace packer (od_trace_pack) through the checker bound by od_trace_pack_bind.sv:
# fill equal to a reference fill and within the buffer, word valid and packet ready by their
# rules, empty, zero bytes above the fill, and a byte the solver picks leaving in its lane with
# its value, for packets of 1 to 16 bytes (assumed). abc pdr.
# Run: sby -f od_trace_pack.sby (or dv/formal/run.sh for all proofs).
[tasks]
fill

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -f od_trace_pack.f --top od_trace_pack_formal_top
prep -top od_trace_pack_formal_top
opt_clean

[files]
od_trace_pack.f
../../../rtl/pkg/od_pkg.sv
../../../rtl/trace/od_trace_pkg.sv
../../../rtl/trace/od_trace_pack.sv
od_trace_pack_props.sv
od_trace_pack_bind.sv
od_trace_pack_formal_top.sv
