# Omaha-DSP timing constraints of od_dsp_top (units: ps, as the ASAP7 platform uses).
# Core and AXI clock clk_i at 400 MHz, debug clock dbg_clk_i at 100 MHz, asynchronous to each
# other. The clocks are not declared as asynchronous groups: a clock group would remove every path
# between them, the crossing words included. Each crossing of the design is constrained below by
# name instead, and any other path between the clocks stays timed at the default relationship of
# the two periods (2.5 ns), so a crossing that does not go through the common cells shows up in
# the report as a path of about one core period. The crossings (doc/common.rst; the debug unit's
# page, Timing): the request and response words of u_dbg (od_cdc_handshake), their toggles and the
# status bits (od_sync), the interrupt inputs (od_sync), the reset-domain synchronizer of
# od_dbg_core and the debug reset (od_rst_sync in each clock).
# Every data port gets an input or output delay of 30 % of its clock period, the budget an
# integrating SoC leaves at the block boundary; the APB port and the debug reset are on dbg_clk_i.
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
set_input_delay  [expr {0.3 * $core_period}] -clock clk     $core_in
set_output_delay [expr {0.3 * $core_period}] -clock clk     $core_out
set_input_delay  [expr {0.3 * $dbg_period}]  -clock dbg_clk $dbg_in
set_output_delay [expr {0.3 * $dbg_period}]  -clock dbg_clk $dbg_out

# ------------------------------------------------------------------------------------------------
# Selection of the crossing flops. The flat netlist names a flop after the net its output
# drives, which may be the name of the register or of a port it feeds, so the constraints select
# flops by the instance path of the crossing cell (a prefix of the flat name) and by structure,
# not by register name.
# ------------------------------------------------------------------------------------------------
# Flops of one instance (flat name prefix "<inst>."), without those of its sub-instances (u_*);
# clock "" takes every clock.
proc od_inst_regs {inst clock} {
  if {$clock eq ""} {
    set regs [all_registers -edge_triggered -cells]
  } else {
    set regs [all_registers -edge_triggered -cells -clock [get_clocks $clock]]
  }
  set kept {}
  foreach reg $regs {
    set name [get_full_name $reg]
    if {[string first "$inst." $name] == 0
        && ![string match "$inst.u_*" $name]} {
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
    error "od_dsp.sdc: no synchronizer flops under $inst"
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
    error "od_dsp.sdc: no first synchronizer stage found under $inst"
  }
  return $first
}

# ------------------------------------------------------------------------------------------------
# Synchronizer inputs: asynchronous
# ------------------------------------------------------------------------------------------------
# The first flop of each od_sync samples a signal that is asynchronous to its clock and may go
# metastable; the following stage gives it a cycle to resolve, and that stage-to-stage path stays
# timed. Each bit is a toggle or a level held for many cycles, so no skew between bits matters.
#   u_dbg.u_req_cdc.u_sync_req  request toggle, debug clock to core clock
#   u_dbg.u_req_cdc.u_sync_ack  acknowledge toggle, core clock to debug clock
#   u_dbg.u_rsp_cdc.u_sync_req  response toggle, core clock to debug clock
#   u_dbg.u_rsp_cdc.u_sync_ack  acknowledge toggle, debug clock to core clock
#   u_dbg.u_status_sync         core status levels (halted, running) into the debug clock
#   u_irq.u_sync                interrupt inputs, asynchronous sources at the irq_i ports
set od_sync_insts {
  u_dbg.u_req_cdc.u_sync_req
  u_dbg.u_req_cdc.u_sync_ack
  u_dbg.u_rsp_cdc.u_sync_req
  u_dbg.u_rsp_cdc.u_sync_ack
  u_dbg.u_status_sync
  u_irq.u_sync
}
foreach inst $od_sync_insts {
  set_false_path -to [od_sync_first $inst]
}

# Reset-domain crossing in the core clock: od_dbg_core passes state kept under the core reset
# (rst_ni) to the debug executor, which is reset by the debug reset only. An asynchronous core
# reset changes those flops at any time while the debug side keeps running, so the inputs of the
# synchronizer u_sync_rdc are asynchronous to it although both sides share clk_i.
set_false_path -to [od_sync_first u_dbg.u_core.u_sync_rdc]

# ------------------------------------------------------------------------------------------------
# Crossing words: src_data_q of each od_cdc_handshake
# ------------------------------------------------------------------------------------------------
# The word is loaded into src_data_q when the source side toggles the request and stays stable
# until the acknowledge has returned; the destination reads it only after the toggle has passed
# two synchronizer flops. Its paths to the destination flops are therefore not single-cycle in
# either clock: they get a max delay of one destination period, without clock latency, so that
# the word settles before the synchronized toggle can be seen (two destination edges later).
# The hold check between the unrelated clocks has no meaning for a word held that long.
# The source-clock flops of the instance are its src_data_q and the request toggle src_req_q,
# whose only path is the synchronizer input above (the false path takes precedence).
foreach {inst src dst period} [list u_dbg.u_req_cdc dbg_clk clk $core_period \
                                    u_dbg.u_rsp_cdc clk dbg_clk $dbg_period] {
  set src_regs [od_inst_regs $inst $src]
  if {[llength $src_regs] == 0} {
    error "od_dsp.sdc: no source registers under $inst"
  }
  set_max_delay -ignore_clock_latency $period -from $src_regs -to [get_clocks $dst]
  set_false_path -hold -from $src_regs -to [get_clocks $dst]
}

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
