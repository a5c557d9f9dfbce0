# Proof of the BIU credit counters and channel stages through the checkers bound by
# od_biu_rd_bind.sv and od_biu_wr_bind.sv.
# Read side (od_biu_rd): credit range and count, reads outstanding on AXI per ID (fetch, load,
# debug), AR stage, one load in flight, exclusive grants, AR hold. Write side (od_biu_wr): credit
# range and count, write table, writes outstanding on AW and W, channel stages, AW/W hold, idle flag, load overlap and the
# write-error address of a tracked store (wr_chan: credits, table, stages, hold; wr_track: the
# tracked store and the pointer invariants it needs).
# Tasks: axim_rd_outstanding / axim_wr_outstanding = 1, 2 (sensor-hub), 4 (npu-control) and 8
# (neither write-side group at 8: PDR runs there past the 10-minute limit of make formal).
# Every task: abc pdr, with the debug requests free (debug reads and writes carry the debug ID,
# doc/biu.rst).
# Run: sby -f od_biu.sby (or dv/formal/run.sh for all proofs).
[tasks]
rd_out1 rd
rd_out2 rd
rd_out4 rd
rd_out8 rd
wr_chan_out1 wr wr_chan
wr_track_out1 wr wr_track
wr_chan_out2 wr wr_chan
wr_track_out2 wr wr_track
wr_chan_out4 wr wr_chan
wr_track_out4 wr wr_track

[options]
mode prove

[engines]
rd: abc pdr
wr_chan: abc pdr
wr_track: abc pdr

[script]
rd_out1: read_slang -D FORMAL -f od_biu_rd.f --top od_biu_rd_formal_top -G Outstanding=1
rd_out2: read_slang -D FORMAL -f od_biu_rd.f --top od_biu_rd_formal_top -G Outstanding=2
rd_out4: read_slang -D FORMAL -f od_biu_rd.f --top od_biu_rd_formal_top -G Outstanding=4
rd_out8: read_slang -D FORMAL -f od_biu_rd.f --top od_biu_rd_formal_top -G Outstanding=8
rd: prep -top od_biu_rd_formal_top
wr_chan_out1: read_slang -D FORMAL -D OD_FORMAL_GROUP=1 -f od_biu_wr.f --top od_biu_wr_formal_top -G Outstanding=1
wr_track_out1: read_slang -D FORMAL -D OD_FORMAL_GROUP=2 -f od_biu_wr.f --top od_biu_wr_formal_top -G Outstanding=1
wr_chan_out2: read_slang -D FORMAL -D OD_FORMAL_GROUP=1 -f od_biu_wr.f --top od_biu_wr_formal_top -G Outstanding=2
wr_track_out2: read_slang -D FORMAL -D OD_FORMAL_GROUP=2 -f od_biu_wr.f --top od_biu_wr_formal_top -G Outstanding=2
wr_chan_out4: read_slang -D FORMAL -D OD_FORMAL_GROUP=1 -f od_biu_wr.f --top od_biu_wr_formal_top -G Outstanding=4
wr_track_out4: read_slang -D FORMAL -D OD_FORMAL_GROUP=2 -f od_biu_wr.f --top od_biu_wr_formal_top -G Outstanding=4
wr: prep -top od_biu_wr_formal_top
memory_map
opt_clean

[files]
od_biu_rd.f
od_biu_wr.f
../../../rtl/pkg/od_pkg.sv
../../../rtl/pkg/od_axi_typedef.svh
../../../rtl/pkg/od_axi_pkg.sv
../../../rtl/debug/od_dbg_pkg.sv
../../../rtl/biu/od_biu_pkg.sv
../../../rtl/common/od_fifo.sv
../../../rtl/biu/od_biu_rd.sv
../../../rtl/biu/od_biu_wr.sv
od_biu_rd_props.sv
od_biu_wr_props.sv
od_biu_rd_bind.sv
od_biu_wr_bind.sv
od_biu_rd_formal_top.sv
od_biu_wr_formal_top.sv
