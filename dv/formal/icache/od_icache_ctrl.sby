# Proof of the instruction cache's request queue (od_icache_ctrl) through the checker bound by
# od_icache_ctrl_bind.sv: queue count equal to a reference and within axim_rd_outstanding, no
# answer with the queue empty or in a kill cycle, and a request the solver picks held in the
# entry at the head plus the requests ahead of it until it is answered (the head is the oldest
# request; answers in request order). Everything else of the unit (control registers, array
# outputs, valid bits, fill buffers) is free.
# Tasks: axim_rd_outstanding = 1, 2 (sensor-hub), 4 (npu-control) and 8. abc pdr.
# Run: sby -f od_icache_ctrl.sby (or dv/formal/run.sh for all proofs).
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
out1: read_slang -D FORMAL -f od_icache_ctrl.f --top od_icache_ctrl_formal_top -G Outstanding=1
out2: read_slang -D FORMAL -f od_icache_ctrl.f --top od_icache_ctrl_formal_top -G Outstanding=2
out4: read_slang -D FORMAL -f od_icache_ctrl.f --top od_icache_ctrl_formal_top -G Outstanding=4
out8: read_slang -D FORMAL -f od_icache_ctrl.f --top od_icache_ctrl_formal_top -G Outstanding=8
prep -top od_icache_ctrl_formal_top
memory_map
opt_clean

[files]
od_icache_ctrl.f
../../../rtl/pkg/od_pkg.sv
../../../rtl/icache/od_icache_pkg.sv
../../../rtl/icache/od_icache_ctrl.sv
od_icache_ctrl_props.sv
od_icache_ctrl_bind.sv
od_icache_ctrl_formal_top.sv
