# Omaha-DSP timing constraints of od_dsp_top (units: ps, as the ASAP7 platform uses).
# Core and AXI clock clk_i at 400 MHz, debug clock dbg_clk_i at 100 MHz, asynchronous to each
# other. The clocks are not declared as asynchronous groups: a clock group would remove every path
# between them, the crossing words included. Each crossing of the design is constrained by name
# in syn/od_xing.tcl (its table: the request and response words of the debug unit and of the
# trace unit's APB window (od_cdc_handshake), the status bits and the interrupt inputs (od_sync),
# the reset-domain synchronizers of the debug unit and the trace window), and any other path
# between the clocks stays timed at the default relationship of the two periods (2.5 ns), so a
# crossing that does not go through the common cells shows up in the report as a path of about
# one core period. The debug
# reset is released by od_rst_sync in each clock (below).
# Every data port gets a maximum input or output delay of 30 % of its clock period (the setup
# budget an integrating SoC leaves at the block boundary) and a minimum delay (the hold budget,
# below); the APB port and the debug reset are on dbg_clk_i.
set core_period 2500
set dbg_period  10000
create_clock -name clk     -period $core_period [get_ports clk_i]
create_clock -name dbg_clk -period $dbg_period  [get_ports dbg_clk_i]
set_clock_uncertainty 50 [all_clocks]

# ------------------------------------------------------------------------------------------------
# Ports
# ------------------------------------------------------------------------------------------------
set dbg_in   [get_ports {apb_req_i* dbg_rst_ni}]
set dbg_out  [get_ports {apb_rsp_o*}]
set core_in  [remove_from_collection [all_inputs] \
                [get_ports {clk_i dbg_clk_i apb_req_i* dbg_rst_ni}]]
set core_out [remove_from_collection [all_outputs] [get_ports {apb_rsp_o*}]]
set_input_delay  -max [expr {0.3 * $core_period}] -clock clk     $core_in
set_output_delay -max [expr {0.3 * $core_period}] -clock clk     $core_out
set_input_delay  -max [expr {0.3 * $dbg_period}]  -clock dbg_clk $dbg_in
set_output_delay -max [expr {0.3 * $dbg_period}]  -clock dbg_clk $dbg_out

# Hold budget at the ports. The SoC's clock tree is balanced with the block's, so the SoC flops
# at the block boundary see the clock edge when the block's own flops do: the minimum delays are
# taken from the clock arrival at a clock pin of one of the block's flops of that clock
# (-reference_pin; with ideal clocks before the tree exists, the edge at the port). An input then
# changes no sooner than the launching flop's clock-to-output after that edge; an output must
# stay stable for the capturing flop's hold time after it. DFFHQNx1_ASAP7_75t_R at the fast
# corner (BC) with 5 to 20 ps slews: clock-to-output at least 32 ps, hold time at most 14 ps,
# from the platform Liberty. The same figures apply to both clocks.
set min_in_delay   30
set min_out_delay -15
set ref_core [lindex [all_registers -edge_triggered -clock [get_clocks clk] -clock_pins] 0]
set ref_dbg  [lindex [all_registers -edge_triggered -clock [get_clocks dbg_clk] -clock_pins] 0]
set_input_delay  -min $min_in_delay  -clock clk     -reference_pin $ref_core $core_in
set_output_delay -min $min_out_delay -clock clk     -reference_pin $ref_core $core_out
set_input_delay  -min $min_in_delay  -clock dbg_clk -reference_pin $ref_dbg  $dbg_in
set_output_delay -min $min_out_delay -clock dbg_clk -reference_pin $ref_dbg  $dbg_out

# ------------------------------------------------------------------------------------------------
# Crossings (syn/od_xing.tcl): every row of its table, from the top
# ------------------------------------------------------------------------------------------------
if {[info exists ::env(OD_XING_TCL)] && $::env(OD_XING_TCL) ne ""} {
  source $::env(OD_XING_TCL)
} else {
  source [file join [file dirname [info script]] od_xing.tcl]
}
od_xing_apply $od_xing_table "" [dict create core [list clk $core_period] \
                                            dbg  [list dbg_clk $dbg_period]]

# ------------------------------------------------------------------------------------------------
# Resets
# ------------------------------------------------------------------------------------------------
# The debug reset dbg_rst_ni asserts asynchronously and is released in each clock by its own
# od_rst_sync: u_rst_sync_dbg in the debug clock and u_rst_sync_dbg_core in the core clock, which
# resets the core-clock ends of the debug crossings (doc/debug.rst, Integration into the core and
# the top level). The port is timed against dbg_clk_i; its paths into core-clock flops are the
# asynchronous clear of u_rst_sync_dbg_core (the release is synchronized by its chain) and, in
# scan test only, the bypass multiplexer of the reset synchronizer, which the tester drives
# statically. Neither is a functional single-cycle path in clk_i.
set_false_path -from [get_ports dbg_rst_ni] -to [get_clocks clk]

# Core reset rst_ni: asynchronous assertion, release through u_rst_sync_core in clk_i (its input
# delay above is on clk_i); no debug-clock flop is reset by it.
