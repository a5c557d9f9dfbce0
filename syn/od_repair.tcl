# Omaha-DSP flow hook (syn/common.mk: PRE_CTS_TCL and PRE_GLOBAL_ROUTE_TCL), sourced by the
# clock-tree and global-route steps of OpenROAD-flow-scripts before their timing repair. The
# ports' hold budget (syn/od_unit.sdc, syn/od_dsp.sdc: 30 ps after the clock edge at the flops)
# needs a delay buffer on most input-to-flop paths of a unit with many ports; the resizer's
# default cap of 20 % of the design's instances in buffers stops the repair with RSZ-0060 before
# hold is met (od_branch_file: 425 buffers on 1,966 cells). The repair may use up to 60 %; a
# repair that needs more still stops with that error.
rename repair_timing_helper od_flow_repair_timing_helper
proc repair_timing_helper {args} {
  od_flow_repair_timing_helper {*}$args -max_buffer_percent 60
}
