# Omaha-DSP unit timing constraints (units: ps), for one unit synthesized as the top by
# make synth-unit. The unit's ports are timed as if a flop drove every input and a flop captured
# every output, so a unit is measured on its own logic over the full 2.5 ns core period:
#   input:  launched by a DFFHQNx1 clock-to-Q arc (set_driving_cell), no further external delay;
#   output: captured with the setup time of a DFFHQNx1 and its D-pin load.
# With OD_UNIT_IO_PCT set (for example 30), every port instead gets the input or output delay
# of that share of the period, the budget syn/od_dsp.sdc gives at the block boundary.
# A unit without a clock port (combinational) is timed against a virtual clock of the same period.
set od_period        2500
# DFFHQNx1_ASAP7_75t_R at the slow corner: setup of D for 20-80 ps slews, and D-pin capacitance
# (fF), from the platform Liberty.
set od_flop_setup    30
set od_flop_d_cap    0.52
set od_flop_cell     DFFHQNx1_ASAP7_75t_R

# Every input port named clk_i or clk_*_i / *_clk_i is a clock of the core period, except the
# debug clock dbg_clk_i (10 ns); two clocks of one unit are asynchronous to each other.
set od_dbg_period 10000
set od_clk_ports {}
foreach od_port [get_ports -quiet {clk_i clk_*_i *_clk_i}] {
  lappend od_clk_ports $od_port
}
set od_clk_names {}
foreach od_port $od_clk_ports {
  set od_name [get_full_name $od_port]
  set od_p [expr {$od_name eq "dbg_clk_i" ? $od_dbg_period : $od_period}]
  create_clock -name $od_name -period $od_p $od_port
  if {$od_name eq "clk_i"} {
    set od_clk_names [linsert $od_clk_names 0 $od_name]
  } else {
    lappend od_clk_names $od_name
  }
}
if {[llength $od_clk_names] == 0} {
  create_clock -name clk -period $od_period
  set od_clk_names clk
}
if {[llength $od_clk_names] > 1} {
  set od_groups {}
  foreach od_name $od_clk_names {
    lappend od_groups -group [get_clocks $od_name]
  }
  set_clock_groups -asynchronous {*}$od_groups
}
set_clock_uncertainty 50 [all_clocks]
# Ports are timed against clk_i where the unit has it, else its one clock (the periods below are
# those of the core clock).
set od_clk [lindex $od_clk_names 0]

set od_inputs  [all_inputs -no_clocks]
set od_outputs [all_outputs]

set od_io_pct 0
if {[info exists ::env(OD_UNIT_IO_PCT)] && $::env(OD_UNIT_IO_PCT) ne ""} {
  set od_io_pct $::env(OD_UNIT_IO_PCT)
}

# Hold budget at the ports (the minimum delays; the figures above are the maximum ones). The
# flops outside the unit see the clock edge when the unit's clock port does (a balanced clock
# tree adds the same latency on both sides). An input then changes no sooner than the launching
# flop's clock-to-output after the edge; an output must stay stable for the capturing flop's
# hold time after it. DFFHQNx1_ASAP7_75t_R at the fast corner (BC) with 5 to 20 ps slews:
# clock-to-output at least 32 ps, hold time at most 14 ps, from the platform Liberty.
set od_min_in_delay   30
set od_min_out_delay -15

if {$od_io_pct == 0} {
  set_input_delay  -max 0 -clock $od_clk $od_inputs
  set_input_delay  -min $od_min_in_delay -clock $od_clk $od_inputs
  set_driving_cell -lib_cell $od_flop_cell -from_pin CLK -pin QN $od_inputs
  set_output_delay -max $od_flop_setup -clock $od_clk $od_outputs
  set_output_delay -min $od_min_out_delay -clock $od_clk $od_outputs
  set_load $od_flop_d_cap $od_outputs
} else {
  set_input_delay  -max [expr {$od_io_pct * $od_period / 100.0}] -clock $od_clk $od_inputs
  set_input_delay  -min $od_min_in_delay -clock $od_clk $od_inputs
  set_output_delay -max [expr {$od_io_pct * $od_period / 100.0}] -clock $od_clk $od_outputs
  set_output_delay -min $od_min_out_delay -clock $od_clk $od_outputs
}
