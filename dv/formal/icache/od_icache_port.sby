# Proof of the instruction cache's BIU fetch-port sharer (od_icache_port) through the checker
# bound by od_icache_port_bind.sv: one requester taken at a time, the request the BIU takes is the
# taken requester's, no request taken while the other requester's beats are outstanding, owner
# and beat count equal to a reference and within 4 x axim_rd_outstanding (no wrap), every beat to
# exactly one requester with the BIU's data, and the beats of a read the solver picks to its
# requester.
# Tasks: axim_rd_outstanding = 1, 2 (sensor-hub), 4 (npu-control) and 8. abc pdr.
# Run: sby -f od_icache_port.sby (or dv/formal/run.sh for all proofs).
[tasks]
out1
out2
out4
out8

[options]
mode prove

[engines]
abc pdr

[script]
out1: read_slang -D FORMAL -f od_icache_port.f --top od_icache_port_formal_top -G Outstanding=1
out2: read_slang -D FORMAL -f od_icache_port.f --top od_icache_port_formal_top -G Outstanding=2
out4: read_slang -D FORMAL -f od_icache_port.f --top od_icache_port_formal_top -G Outstanding=4
out8: read_slang -D FORMAL -f od_icache_port.f --top od_icache_port_formal_top -G Outstanding=8
prep -top od_icache_port_formal_top
opt_clean

[files]
od_icache_port.f
../../../rtl/pkg/od_pkg.sv
../../../rtl/icache/od_icache_port.sv
od_icache_port_props.sv
od_icache_port_bind.sv
od_icache_port_formal_top.sv
