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
# debug clock dbg_clk_i (10 ns). The clocks of a unit are not declared as asynchronous groups,
# as in syn/od_dsp.sdc: its crossings get the named exceptions of syn/od_xing.tcl (below) and any
# other path between its clocks stays timed.
set od_dbg_period 10000
set od_clk_ports {}
foreach od_port [get_ports -quiet {clk_i clk_*_i *_clk_i}] {
  lappend od_clk_ports $od_port
}
set od_clk_names {}
set od_periods [dict create]
foreach od_port $od_clk_ports {
  set od_name [get_full_name $od_port]
  set od_p [expr {$od_name eq "dbg_clk_i" ? $od_dbg_period : $od_period}]
  create_clock -name $od_name -period $od_p $od_port
  dict set od_periods $od_name $od_p
  if {$od_name eq "clk_i"} {
    set od_clk_names [linsert $od_clk_names 0 $od_name]
  } else {
    lappend od_clk_names $od_name
  }
}
if {[llength $od_clk_names] == 0} {
  create_clock -name clk -period $od_period
  set od_clk_names clk
  dict set od_periods clk $od_period
}
set_clock_uncertainty 50 [all_clocks]
# Ports are timed against clk_i where the unit has it, else its first clock, except the ports of
# another clock's domain: the APB port and the debug reset on dbg_clk_i, the source and
# destination sides of od_cdc_handshake on clk_src_i and clk_dst_i.
set od_clk [lindex $od_clk_names 0]
set od_domain_ports [dict create \
  dbg_clk_i {apb_req_i* apb_rsp_o* dbg_rst_ni} \
  clk_src_i {src_* rst_src_ni} \
  clk_dst_i {dst_* rst_dst_ni}]

# ------------------------------------------------------------------------------------------------
# Crossings (syn/od_xing.tcl): the rows of its table under the unit's instance path in
# od_dsp_top; the common cells synthesized alone carry their own row. A unit with two clocks and
# no row stops the constraints, so that no crossing of a unit is left unconstrained.
# ------------------------------------------------------------------------------------------------
if {[info exists ::env(OD_XING_TCL)] && $::env(OD_XING_TCL) ne ""} {
  source $::env(OD_XING_TCL)
} else {
  source [file join [file dirname [info script]] od_xing.tcl]
}
set od_unit ""
if {[info exists ::env(OD_UNIT)]} {
  set od_unit $::env(OD_UNIT)
}
set od_unit_scope [dict create od_dbg u_dbg od_dbg_core u_dbg.u_core od_trace u_trace \
                     od_trace_apb u_trace.u_apb od_irq_ctrl u_irq]
set od_role_of [dict create clk_i core dbg_clk_i dbg clk_src_i src clk_dst_i dst clk core]
set od_roles [dict create]
foreach od_name $od_clk_names {
  if {[dict exists $od_role_of $od_name]} {
    dict set od_roles [dict get $od_role_of $od_name] \
      [list $od_name [dict get $od_periods $od_name]]
  }
}
set od_xing_rows 0
if {$od_unit eq "od_cdc_handshake"} {
  set od_xing_rows [od_xing_apply "handshake {} src dst" "" $od_roles]
} elseif {$od_unit eq "od_sync"} {
  set od_xing_rows [od_xing_apply "sync {}" "" $od_roles]
} elseif {[dict exists $od_unit_scope $od_unit]} {
  set od_xing_rows [od_xing_apply $od_xing_table [dict get $od_unit_scope $od_unit] $od_roles]
}
if {[llength $od_clk_names] > 1 && $od_xing_rows == 0} {
  error "od_unit.sdc: $od_unit has the clocks $od_clk_names and no crossing row of od_xing.tcl"
}
# The debug reset: asynchronous assertion, released in each clock by its own od_rst_sync; its
# paths into core-clock flops are asynchronous clears (syn/od_dsp.sdc, Resets)
if {[llength [get_ports -quiet dbg_rst_ni]] > 0 && [llength [get_clocks -quiet clk_i]] > 0} {
  set_false_path -from [get_ports dbg_rst_ni] -to [get_clocks clk_i]
}

# ------------------------------------------------------------------------------------------------
# Port delays
# ------------------------------------------------------------------------------------------------
set od_io_pct 0
if {[info exists ::env(OD_UNIT_IO_PCT)] && $::env(OD_UNIT_IO_PCT) ne ""} {
  set od_io_pct $::env(OD_UNIT_IO_PCT)
}

# Hold budget at the ports (the minimum delays; the figures above are the maximum ones). The
# SoC's clock tree is balanced with the unit's, so the flops outside see the clock edge when the
# unit's own flops do: the minimum delays are taken from the clock arrival at a clock pin of one
# of the unit's flops (-reference_pin; with ideal clocks before the tree exists, the edge at the
# port). An input then changes no sooner than the launching flop's clock-to-output after that
# edge; an output must stay stable for the capturing flop's hold time after it.
# DFFHQNx1_ASAP7_75t_R at the fast corner (BC) with 5 to 20 ps slews: clock-to-output at least
# 32 ps, hold time at most 14 ps, from the platform Liberty.
set od_min_in_delay   30
set od_min_out_delay -15
# One flop clock pin of each clock (none for a unit without flops of that clock: the port edge)
proc od_ref_pin {clock} {
  set pins [all_registers -edge_triggered -clock [get_clocks $clock] -clock_pins]
  if {[llength $pins] == 0} {
    return {}
  }
  return [list -reference_pin [lindex $pins 0]]
}

# The ports of each clock: those of the domain lists above, the rest on od_clk
set od_port_clock [dict create]
foreach od_port [concat [all_inputs -no_clocks] [all_outputs]] {
  set od_pname [get_full_name $od_port]
  set od_c $od_clk
  dict for {od_dclk od_pats} $od_domain_ports {
    if {![dict exists $od_periods $od_dclk]} {
      continue
    }
    foreach od_pat $od_pats {
      if {[string match $od_pat $od_pname]} {
        set od_c $od_dclk
      }
    }
  }
  dict lappend od_port_clock $od_c $od_port
}

foreach od_c [dict keys $od_port_clock] {
  set od_inputs {}
  set od_outputs {}
  foreach od_port [dict get $od_port_clock $od_c] {
    if {[get_property $od_port direction] eq "input"} {
      lappend od_inputs $od_port
    } else {
      lappend od_outputs $od_port
    }
  }
  set od_io [expr {$od_io_pct * [dict get $od_periods $od_c] / 100.0}]
  set od_ref [od_ref_pin $od_c]
  if {[llength $od_inputs] > 0} {
    if {$od_io_pct == 0} {
      set_driving_cell -lib_cell $od_flop_cell -from_pin CLK -pin QN $od_inputs
    }
    set_input_delay  -max $od_io -clock $od_c $od_inputs
    set_input_delay  -min $od_min_in_delay -clock $od_c {*}$od_ref $od_inputs
  }
  if {[llength $od_outputs] > 0} {
    if {$od_io_pct == 0} {
      set_load $od_flop_d_cap $od_outputs
      set_output_delay -max $od_flop_setup -clock $od_c $od_outputs
    } else {
      set_output_delay -max $od_io -clock $od_c $od_outputs
    }
    set_output_delay -min $od_min_out_delay -clock $od_c {*}$od_ref $od_outputs
  }
}
