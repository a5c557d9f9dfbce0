# Proof of the AXI-slave write path (od_axi_slave_wr) with its AW queue, burst generator, W
# FIFO, lane queues and B tracking, through the checkers bound by od_axi_slave_wr_bind.sv and
# od_axi_slave_ax_bind.sv (the queue's burst_done rule is asserted here), group 1 of
# od_axi_slave_wr_props (OD_FORMAL_GROUP=1): at most axis_outstanding bursts from AW to B, the W
# FIFO within its depth, each lane within its depth and valid exactly with a word, B valid
# exactly when the oldest burst's last beat has moved and every word up to it has been granted.
# Not proved here (PDR did not decide within 15 minutes; checked as bound assertions in every
# top-level test): the write path's group 2 (W beats per burst, last beat, B ID) and every group
# of the read path (od_axi_slave_rd_props: counts, credits and responses, order). The read
# path's harness (od_axi_slave_rd_formal_top.sv) stays in the file list for such a task.
# Tasks: axis_outstanding = 2 (sensor-hub, its TCM map) and 4 (npu-control). abc pdr.
# Run: sby -f od_axi_slave_path.sby (or dv/formal/run.sh for all proofs).
[tasks]
wr_cnt_out2 wr
wr_cnt_out4 wr

[options]
mode prove

[engines]
abc pdr

[script]
wr_cnt_out2: read_slang -D FORMAL -D OD_FORMAL_GROUP=1 -f od_axi_slave_path.f --top od_axi_slave_wr_formal_top -G Outstanding=2 -G Sensor=1
wr_cnt_out4: read_slang -D FORMAL -D OD_FORMAL_GROUP=1 -f od_axi_slave_path.f --top od_axi_slave_wr_formal_top -G Outstanding=4 -G Sensor=0
wr: prep -top od_axi_slave_wr_formal_top
memory_map
opt_clean

[files]
od_axi_slave_path.f
../../../rtl/pkg/od_pkg.sv
../../../rtl/pkg/od_axi_typedef.svh
../../../rtl/pkg/od_axi_pkg.sv
../../../rtl/pkg/od_tcm_pkg.sv
../../../rtl/tcm/od_axi_slave_pkg.sv
../../../rtl/common/od_fifo.sv
../../../rtl/tcm/od_axi_slave_ax.sv
../../../rtl/tcm/od_axi_slave_burst.sv
../../../rtl/tcm/od_axi_slave_rd.sv
../../../rtl/tcm/od_axi_slave_wr.sv
od_axi_slave_ax_props.sv
od_axi_slave_ax_bind.sv
od_axi_slave_rd_props.sv
od_axi_slave_rd_bind.sv
od_axi_slave_wr_props.sv
od_axi_slave_wr_bind.sv
od_axi_slave_rd_formal_top.sv
od_axi_slave_wr_formal_top.sv
