# Omaha-DSP clock- and reset-domain crossings, sourced by syn/od_dsp.sdc (od_dsp_top) and
# syn/od_unit.sdc (one unit as the top), so that a unit laid out alone carries the same named
# exceptions as the block. No clock group is declared anywhere: a group would remove every path
# between the clocks, the crossing words included. Each crossing is constrained by the instance
# path of its common cell; any other path between the clocks stays timed at the default
# relationship of the two periods (2.5 ns), so a crossing that does not go through the common
# cells shows up as a path of about one core period.
#
# Crossing table: one row per common-cell instance, its path from od_dsp_top.
#   handshake <path> <src> <dst>  od_cdc_handshake: the first stage of u_sync_req (in dst) and of
#                                 u_sync_ack (in src) is asynchronous; the word src_data_q gets a
#                                 max delay of one dst period and no hold check
#   sync <path>                   od_sync: its first stage samples an asynchronous signal
# Clock roles: core (clk_i, 2.5 ns) and dbg (dbg_clk_i, 10 ns); the role names are mapped to the
# clock names of the SDC that applies the table (od_xing_apply).
set od_xing_table {
  handshake u_dbg.u_req_cdc           dbg  core
  handshake u_dbg.u_rsp_cdc           core dbg
  sync      u_dbg.u_status_sync
  sync      u_dbg.u_core.u_sync_rdc
  sync      u_dbg.u_core.u_sync_dbg_live
  sync      u_dbg.u_core.u_op_hs.u_sync_req
  sync      u_dbg.u_core.u_op_hs.u_sync_rsp
  sync      u_dbg.u_core.u_rst_both
  handshake u_trace.u_apb.u_cdc_req   dbg  core
  handshake u_trace.u_apb.u_cdc_rsp   core dbg
  sync      u_trace.u_apb_hs.u_sync_req
  sync      u_trace.u_apb_hs.u_sync_rsp
  sync      u_trace.u_rst_both
  sync      u_irq.u_sync
}
# What each row is (doc/common.rst; the debug unit's and trace unit's pages, Timing):
#   u_dbg.u_req_cdc, u_rsp_cdc          debug request word (debug to core clock) and response
#                                       word (core to debug clock), toggles and acknowledges
#   u_dbg.u_status_sync                 core status levels (halted, running) into the debug clock
#   u_dbg.u_core.u_sync_rdc             reset-domain crossing in the core clock: state kept under
#                                       the core reset (rst_ni: halted, halt request) read by the
#                                       debug executor, which only the debug reset resets; an
#                                       asynchronous core reset changes those flops at any time,
#                                       so the inputs of this synchronizer are asynchronous
#                                       although both sides share clk_i
#   u_dbg.u_core.u_sync_dbg_live        the debug reset into the core clock for the debug
#                                       configuration, run control and access port, and for
#                                       the trace window's register block (through od_dsp_top):
#                                       its source flag is cleared by the debug reset at any time
#   u_dbg.u_core.u_op_hs.u_sync_req,    reset-domain handshake (od_rdc_handshake) of the debug
#   u_dbg.u_core.u_op_hs.u_sync_rsp     operations in the core clock: start and tag of the
#                                       executor (debug reset, dropped by it at any time) into
#                                       the access port, and the access port's live flag, done
#                                       flag and tag (core reset) into the executor
#   u_dbg.u_core.u_rst_both             combined reset (od_rst_both): its chain samples the OR of
#                                       the core and debug resets, which falls when the second
#                                       of them asserts, at any time
#   u_trace.u_apb.u_cdc_req, u_cdc_rsp  the trace registers' APB window: request and response
#                                       words, as the debug unit's
#   u_trace.u_apb_hs.u_sync_req,        the trace window's reset-domain handshake: the bridge's
#   u_trace.u_apb_hs.u_sync_rsp         request and tag (debug reset) into the register block,
#                                       the block's live flag, done flag and tag (core reset)
#                                       into the bridge
#   u_trace.u_rst_both                  the trace unit's combined reset, as the debug unit's
#   u_irq.u_sync                        interrupt inputs, asynchronous sources at the irq_i ports

# The flat netlist names a flop after the net its output drives, which may be the name of the
# register or of a port it feeds, so flops are selected by the instance path of the crossing cell
# (a prefix of the flat name) and by structure, not by register name.
# Flops of one instance (flat name prefix "<inst>."; "" is the top), without those of its
# sub-instances (u_*); clock "" takes every clock.
proc od_inst_regs {inst clock} {
  if {$clock eq ""} {
    set regs [all_registers -edge_triggered -cells]
  } else {
    set regs [all_registers -edge_triggered -cells -clock [get_clocks $clock]]
  }
  set pfx [expr {$inst eq "" ? "" : "$inst."}]
  set kept {}
  foreach reg $regs {
    set name [get_full_name $reg]
    if {[string equal -length [string length $pfx] $pfx $name]
        && ![string match "${pfx}u_*" $name]} {
      lappend kept $reg
    }
  }
  return $kept
}

# First stage of an od_sync instance: its flops whose D input is not driven by another flop of
# the same instance. The path to a D pin is followed back through buffers and inverters (cells
# with one input), as mapping puts an inverter behind a QN output. Stops with an error when the
# instance has no flop, so a renamed instance cannot leave a crossing unconstrained.
proc od_sync_first {inst} {
  set regs [od_inst_regs $inst ""]
  if {[llength $regs] == 0} {
    error "od_xing.tcl: no synchronizer flops under '$inst'"
  }
  set own [dict create]
  foreach reg $regs {
    dict set own [get_full_name $reg] 1
  }
  set first {}
  foreach reg $regs {
    set pin [get_pins -quiet [get_full_name $reg]/D]
    if {[llength $pin] == 0} {
      continue
    }
    set from_own 0
    for {set hop 0} {$hop < 8} {incr hop} {
      set drv [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction==output"]
      if {[llength $drv] != 1} {
        break
      }
      set cell [get_cells -of_objects $drv]
      if {[dict exists $own [get_full_name $cell]]} {
        set from_own 1
        break
      }
      set ins [get_pins -quiet -of_objects $cell -filter "direction==input"]
      if {[llength $ins] != 1} {
        break
      }
      set pin $ins
    }
    if {!$from_own} {
      lappend first [get_pins [get_full_name $reg]/D]
    }
  }
  if {[llength $first] == 0} {
    error "od_xing.tcl: no first synchronizer stage found under '$inst'"
  }
  return $first
}

# Path of a sub-instance: "" joins as the top
proc od_xing_join {a b} {
  if {$a eq ""} {
    return $b
  }
  return "$a.$b"
}

# Synchronizer input: the first flop samples a signal asynchronous to its clock and may go
# metastable; the following stage gives it a cycle to resolve, and that stage-to-stage path stays
# timed. With the first stage untimed, the bits of one instance may be taken one cycle apart.
# Each bit is a toggle or a level held for many cycles, or one of a pair whose receiver allows
# for that skew: a start or request and its tag (u_sync_op, u_sync_apb) change at different
# edges, the tag at least a cycle before the start rises, and the tag is taken only once it has
# been the same for a cycle; a done flag and its tag (both u_sync_rdc) are read for one tag
# value, which they show together only after the flag has risen with it. No skew between bits
# then makes a receiver take an operation twice or take a wrong one.
proc od_xing_sync {inst} {
  set_false_path -to [od_sync_first $inst]
}

# Handshake word: src_data_q is loaded when the source toggles the request and stays stable
# until the acknowledge has returned; the destination reads it only after the toggle has passed
# two synchronizer flops. Its paths to the destination flops are therefore not single-cycle in
# either clock: they get a max delay of one destination period, without clock latency, so that
# the word settles before the synchronized toggle can be seen (two destination edges later). The
# hold check between the unrelated clocks has no meaning for a word held that long. The
# source-clock flops of the instance are src_data_q and the request toggle src_req_q, whose only
# path is the synchronizer input (the false path takes precedence).
proc od_xing_handshake {inst src dst dst_period} {
  od_xing_sync [od_xing_join $inst u_sync_req]
  od_xing_sync [od_xing_join $inst u_sync_ack]
  set src_regs [od_inst_regs $inst $src]
  if {[llength $src_regs] == 0} {
    error "od_xing.tcl: no source registers under '$inst'"
  }
  set_max_delay -ignore_clock_latency $dst_period -from $src_regs -to [get_clocks $dst]
  set_false_path -hold -from $src_regs -to [get_clocks $dst]
}

# Apply the rows of the table under scope (a path from od_dsp_top, "" for the top itself), with
# the scope prefix removed; clocks maps each role to {clock name, period}. A scope with no row
# applies nothing. Returns the number of rows applied.
proc od_xing_apply {table scope clocks} {
  set pfx [expr {$scope eq "" ? "" : "$scope."}]
  set n 0
  foreach row [split [string trim $table] "\n"] {
    set row [string trim $row]
    if {$row eq ""} {
      continue
    }
    set kind [lindex $row 0]
    set path [lindex $row 1]
    if {![string equal -length [string length $pfx] $pfx $path]} {
      continue
    }
    set inst [string range $path [string length $pfx] end]
    switch -- $kind {
      sync {
        od_xing_sync $inst
      }
      handshake {
        set src [lindex [dict get $clocks [lindex $row 2]] 0]
        set dst [dict get $clocks [lindex $row 3]]
        od_xing_handshake $inst $src [lindex $dst 0] [lindex $dst 1]
      }
      default {
        error "od_xing.tcl: unknown crossing kind '$kind'"
      }
    }
    incr n
  }
  return $n
}
