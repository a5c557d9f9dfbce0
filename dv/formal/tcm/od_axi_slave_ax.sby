# Proof of the AXI-slave request queue (od_axi_slave_ax) with od_axi_slave_ax_props beside it:
# ready exactly when the FIFO has room and fewer than axis_outstanding bursts are outstanding
# (no overflow of either), head valid exactly with a queued request, head the oldest accepted
# request (order), under burst_done only for a burst that left the head (assumed here, asserted
# in the path proofs of od_axi_slave_path.sby). Tasks: axis_outstanding = 1, 2 (sensor-hub),
# 4 (npu-control) and 8. abc pdr.
# Run: sby -f od_axi_slave_ax.sby (or dv/formal/run.sh for all proofs).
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
out1: read_slang -D FORMAL -f od_axi_slave_ax.f --top od_axi_slave_ax_formal_top -G Outstanding=1
out2: read_slang -D FORMAL -f od_axi_slave_ax.f --top od_axi_slave_ax_formal_top -G Outstanding=2
out4: read_slang -D FORMAL -f od_axi_slave_ax.f --top od_axi_slave_ax_formal_top -G Outstanding=4
out8: read_slang -D FORMAL -f od_axi_slave_ax.f --top od_axi_slave_ax_formal_top -G Outstanding=8
prep -top od_axi_slave_ax_formal_top
memory_map
opt_clean

[files]
od_axi_slave_ax.f
../../../rtl/pkg/od_pkg.sv
../../../rtl/pkg/od_tcm_pkg.sv
../../../rtl/tcm/od_axi_slave_pkg.sv
../../../rtl/common/od_fifo.sv
../../../rtl/tcm/od_axi_slave_ax.sv
od_axi_slave_ax_props.sv
od_axi_slave_ax_formal_top.sv
