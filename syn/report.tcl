# Omaha-DSP timing and size report (OpenROAD / OpenSTA), run inside the ORFS environment by
# syn/syn.mk through the flow's `run` target. It reads one stage's database, the Liberty of the
# requested corners and the stage's SDC, and writes:
#   $OD_OUT/timing.rpt  worst setup slack and TNS per corner, a table of the OD_PATHS worst paths
#                       (slack, kind, start and end point, logic depth), their full reports with
#                       per-stage delays, the worst path of each kind (register or port at each
#                       end), cell usage and area;
#   $OD_OUT/distinct.rpt full reports of the worst path per distinct start and end signal;
#   $OD_OUT/check_setup.rpt unclocked registers, unconstrained end points and ports, loops;
#   $OD_OUT/summary.txt one "key value" line per figure, for doc/timing.rst and the make targets.
# Environment (beside the flow's): OD_ODB (database), OD_OUT (folder), OD_CORNERS (WC, or WC BC),
# OD_PATHS (number of paths), OD_TITLE (first line of the report), OD_SDC (constraints; default
# the synthesis SDC). It times synthesized netlists (make synth, make synth-unit): there is no
# clock tree and no reset buffering, so clocks are ideal and the asynchronous reset (recovery and
# removal) checks are left out; only data pins are timed. Layouts: syn/pnr_report.tcl.

proc od_env {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set od_odb     $::env(OD_ODB)
set od_out     $::env(OD_OUT)
set od_corners [od_env OD_CORNERS WC]
set od_paths   [od_env OD_PATHS 20]
set od_title   [od_env OD_TITLE $::env(DESIGN_NAME)]
set od_sdc     [od_env OD_SDC $::env(RESULTS_DIR)/1_synth.sdc]
file mkdir $od_out

# ------------------------------------------------------------------------------------------------
# Load: database, Liberty per corner, constraints
# ------------------------------------------------------------------------------------------------
read_db $od_odb
if {[llength $od_corners] > 1} {
  define_corners {*}$od_corners
  foreach corner $od_corners {
    foreach lib $::env(${corner}_LIB_FILES) {
      read_liberty -corner $corner $lib
    }
  }
} else {
  foreach lib $::env(${od_corners}_LIB_FILES) {
    read_liberty $lib
  }
}
read_sdc $od_sdc
sta::set_recovery_removal_checks_enabled 0

set rpt [open $od_out/timing.rpt w]
set sum [open $od_out/summary.txt w]

proc od_line {fh text} {
  puts $fh $text
}

# Start or end point kind of a path end: a port or a register/macro pin.
proc od_kind {pe} {
  set sp [get_property $pe startpoint]
  set ep [get_property $pe endpoint]
  set s [expr {[get_property $sp is_port] ? "in" : "reg"}]
  set e [expr {[get_property $ep is_port] ? "out" : "reg"}]
  return "$s->$e"
}

proc od_name {pin} {
  return [get_full_name $pin]
}

# Signal of a start or end point: the register or port name without the mapped-cell suffix, flop
# pin, bit and generate indices (u_core.u_ex.lsu_req_o[133]$_DFFE_PN_/Q -> u_core.u_ex.lsu_req_o);
# a macro keeps its pin name (.../u_macro/addr_in).
proc od_signal {name} {
  regsub {\$_[A-Za-z0-9_]*_(/[A-Za-z0-9_]+)?$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {\[\*\]$} $name {} name
  return $name
}

proc od_slack {pe} {
  return [format %.1f [get_property $pe slack]]
}

# Logic depth: cell arcs along the data path (instance pins between start and end, halved).
proc od_depth {pe} {
  set pts [get_property $pe points]
  set n [expr {([llength $pts] - 2) / 2}]
  return [expr {$n < 0 ? 0 : $n}]
}

# ------------------------------------------------------------------------------------------------
# Header and slack summary
# ------------------------------------------------------------------------------------------------
od_line $rpt "# $od_title"
set od_date [clock format [clock seconds] -format %Y-%m-%d]
set od_periods [lmap c [all_clocks] {format %s=%s [get_full_name $c] [get_property $c period]}]
od_line $rpt "# database [file tail $od_odb], corners $od_corners, date $od_date"
od_line $rpt "# periods (ps): [join $od_periods {, }]"
od_line $rpt ""
od_line $sum "design $::env(DESIGN_NAME)"
od_line $sum "title $od_title"
od_line $sum "date $od_date"
od_line $sum "corners $od_corners"

foreach corner $od_corners {
  if {[llength $od_corners] > 1} {
    set ends [find_timing_paths -path_delay max -scenes $corner -group_path_count 1 \
                -sort_by_slack]
  } else {
    set ends [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
  }
  set wns "none"
  if {[llength $ends] > 0} {
    set wns [od_slack [lindex $ends 0]]
  }
  od_line $rpt "worst setup slack at $corner: $wns ps"
  od_line $sum "wns_setup_$corner $wns"
}
set tns [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
od_line $rpt "total negative setup slack: [format %.1f $tns] ps"
od_line $sum "tns_setup [format %.1f $tns]"
# ------------------------------------------------------------------------------------------------
# Worst path of each kind (port or register at each end)
# ------------------------------------------------------------------------------------------------
set in_ports [all_inputs -no_clocks]
set out_ports [all_outputs]
set reg_clk [all_registers -clock_pins]
set reg_data [all_registers -data_pins]
od_line $rpt ""
od_line $rpt "worst path of each kind (slack ps, start -> end):"
foreach {kind from to} [list reg->reg $reg_clk $reg_data in->reg $in_ports $reg_data \
                             reg->out $reg_clk $out_ports in->out $in_ports $out_ports] {
  set ends {}
  if {[llength $from] > 0 && [llength $to] > 0} {
    set ends [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1 \
                -sort_by_slack]
  }
  if {[llength $ends] > 0} {
    set pe [lindex $ends 0]
    od_line $rpt [format "  %-8s %9s  %s -> %s" $kind [od_slack $pe] \
                    [od_name [get_property $pe startpoint]] [od_name [get_property $pe endpoint]]]
    od_line $sum "wns_$kind [od_slack $pe]"
  } else {
    od_line $rpt [format "  %-8s %9s" $kind "none"]
    od_line $sum "wns_$kind none"
  }
}

# Latch end points (the clock-gate enable latches) take time borrowing: a path that arrives after
# the latch opens reports 0 slack and passes the borrowed time on. Their worst slack is listed
# apart from that of the flop data pins.
foreach {kind to} [list flops [all_registers -edge_triggered -data_pins] \
                        latches [all_registers -level_sensitive -data_pins]] {
  set ends {}
  if {[llength $to] > 0} {
    set ends [find_timing_paths -path_delay max -to $to -group_path_count 1 -sort_by_slack]
  }
  set v [expr {[llength $ends] > 0 ? [od_slack [lindex $ends 0]] : "none"}]
  od_line $rpt [format "  to %-5s %9s" $kind $v]
  od_line $sum "wns_to_$kind $v"
}

# ------------------------------------------------------------------------------------------------
# Table and full reports of the worst paths (one per end point)
# ------------------------------------------------------------------------------------------------
set ends [find_timing_paths -path_delay max -group_path_count $od_paths -endpoint_path_count 1 \
            -sort_by_slack]
set ends [lrange $ends 0 [expr {$od_paths - 1}]]
od_line $rpt ""
od_line $rpt "$od_paths worst setup paths, one per end point:"
od_line $rpt [format "  %3s %9s %-8s %5s  %s" "#" "slack" "kind" "depth" "start -> end"]
set i 0
foreach pe $ends {
  incr i
  od_line $rpt [format "  %3d %9s %-8s %5d  %s -> %s" $i [od_slack $pe] [od_kind $pe] \
                  [od_depth $pe] [od_name [get_property $pe startpoint]] \
                  [od_name [get_property $pe endpoint]]]
  if {$i <= 3} {
    set sp [od_name [get_property $pe startpoint]]
    set ep [od_name [get_property $pe endpoint]]
    od_line $sum "path$i [od_slack $pe] [od_kind $pe] $sp -> $ep"
  }
}

# The same, one path per distinct start and end signal (bit and generate indices dropped): the
# breadth of the critical logic, which the table above hides when one signal ends on many bits.
set scan [find_timing_paths -path_delay max -group_path_count [od_env OD_SCAN 5000] \
            -endpoint_path_count 1 -sort_by_slack]
od_line $rpt ""
od_line $rpt "$od_paths worst setup paths, one per distinct start and end signal:"
od_line $rpt [format "  %3s %9s %-8s %5s  %s" "#" "slack" "kind" "depth" \
                "start -> end (worst bits)"]
set seen [dict create]
set distinct {}
set i 0
foreach pe $scan {
  set sp [od_name [get_property $pe startpoint]]
  set ep [od_name [get_property $pe endpoint]]
  set key "[od_signal $sp] -> [od_signal $ep]"
  if {[dict exists $seen $key]} {
    continue
  }
  dict set seen $key 1
  lappend distinct $pe
  incr i
  od_line $rpt [format "  %3d %9s %-8s %5d  %s" $i [od_slack $pe] [od_kind $pe] [od_depth $pe] \
                  $key]
  od_line $rpt [format "  %3s %9s %-8s %5s    (%s -> %s)" "" "" "" "" $sp $ep]
  od_line $sum "distinct$i [od_slack $pe] [od_kind $pe] $key"
  if {$i >= $od_paths} {
    break
  }
}
close $rpt

# Full reports of the distinct paths.
sta::redirect_file_begin $od_out/distinct.rpt
sta::report_path_ends $distinct
sta::redirect_file_end

# ------------------------------------------------------------------------------------------------
# Clock crossings
# ------------------------------------------------------------------------------------------------
# Every timed path from one clock to another, per ordered pair: those under a max-delay exception
# (the crossing words of the SDC) and the others, timed at the default relationship of the two
# periods, which are crossings the SDC does not name (a design error unless the SDC says why).
# Paths under a false path are not timed and not listed here; the exceptions in force are copied
# from the constraints into crossings.rpt with the number of pins each names, and check_setup
# below lists end points left without any check.
set xrpt [open $od_out/crossings.rpt w]
puts $xrpt "# Clock crossings of $od_title ($od_date)"
set n_xing_other 0
set n_xing_named 0
foreach a [all_clocks] {
  foreach b [all_clocks] {
    if {$a eq $b} {
      continue
    }
    set an [get_full_name $a]
    set bn [get_full_name $b]
    set pes [find_timing_paths -path_delay max -from $a -to $b -group_path_count 1000000 \
               -endpoint_path_count 1 -sort_by_slack]
    set n_md 0
    set n_other 0
    set worst "none"
    set others {}
    foreach pe $pes {
      if {$worst eq "none"} {
        set worst [od_slack $pe]
      }
      if {[$pe is_path_delay]} {
        incr n_md
      } else {
        incr n_other
        lappend others $pe
      }
    }
    incr n_xing_other $n_other
    incr n_xing_named $n_md
    puts $xrpt ""
    puts $xrpt "$an -> $bn: $n_md end points under max delay, $n_other other, worst slack $worst ps"
    set starts [dict create]
    foreach pe $pes {
      set key [od_signal [od_name [get_property $pe startpoint]]]
      dict incr starts "[expr {[$pe is_path_delay] ? {max delay} : {other}}] from $key"
    }
    dict for {key n} $starts {
      puts $xrpt "  $key: $n end points"
    }
    foreach pe [lrange $others 0 19] {
      puts $xrpt [format "  other %9s  %s -> %s" [od_slack $pe] \
                    [od_name [get_property $pe startpoint]] [od_name [get_property $pe endpoint]]]
    }
    od_line $sum "xing_${an}_${bn} max_delay $n_md other $n_other worst $worst"
  }
}
od_line $sum "xing_other $n_xing_other"
# End points under a crossing word's max delay, and the number of clocks: a design with two
# clocks and none is one whose crossings are hidden (a clock group) or unnamed
od_line $sum "xing_named $n_xing_named"
od_line $sum "clocks [llength [all_clocks]]"

# The exceptions of the constraints as the timer wrote them (one command per block).
set fh [open $od_sdc r]
set text [read $fh]
close $fh
set cmd ""
foreach line [split $text "\n"] {
  if {$cmd ne "" || [regexp {^set_(false_path|max_delay|multicycle_path)} $line]} {
    append cmd "$line\n"
    if {![regexp {\\$} $line]} {
      set head [lindex [split $cmd "\n"] 0]
      set n_pins [regexp -all {get_(pins|cells|ports|clocks) } $cmd]
      puts $xrpt ""
      set value ""
      regexp {\]\s+([0-9.]+)\s*$} $cmd -> value
      puts $xrpt "exception: [string trimright $head "\\ "] $value ($n_pins objects)"
      set groups [dict create]
      foreach {all kind name} [regexp -all -inline {get_(pins|cells|ports|clocks) \{([^\}]*)\}} \
                                 $cmd] {
        dict incr groups "$kind [od_signal $name]"
      }
      dict for {key n} $groups {
        puts $xrpt "  $key ($n)"
      }
      set cmd ""
    }
  }
}
close $xrpt
set fh [open $od_out/timing.rpt a]
puts $fh ""
puts $fh "clock crossings: $n_xing_other timed paths outside the named crossings (crossings.rpt)"
close $fh

# Constraint checks: registers without a clock, end points without a check, ports without a
# delay and combinational loops, listed in check_setup.rpt and counted in the summary.
check_setup -verbose -no_clock -unconstrained_endpoints -loops -no_input_delay \
  -no_output_delay > $od_out/check_setup.rpt
set fh [open $od_out/check_setup.rpt r]
set n_check 0
set n_loops 0
foreach line [split [read $fh] "\n"] {
  if {[regexp {^\s+\S} $line]} {
    incr n_check
  }
  regexp {There are (\d+) combinational loops} $line -> n_loops
}
close $fh
od_line $sum "check_setup_items $n_check"
od_line $sum "comb_loops $n_loops"
set fh [open $od_out/timing.rpt a]
puts $fh ""
puts $fh "check_setup: $n_check listed items, $n_loops combinational loops (check_setup.rpt)"
close $fh

# Full path reports (per-stage incremental delays, fanout, capacitance and slew).
report_checks -path_delay max -group_path_count $od_paths -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout capacitance slew input_pin} -digits 1 >> $od_out/timing.rpt

# ------------------------------------------------------------------------------------------------
# Size
# ------------------------------------------------------------------------------------------------
# Fillers, decaps and tap cells of a placed design are counted apart from the logic cells.
set block [ord::get_db_block]
set n_std 0
set n_macro 0
set n_phys 0
set a_std 0.0
set a_macro 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
array set masters {}
foreach inst [$block getInsts] {
  set m [$inst getMaster]
  set a [expr {double([$m getWidth]) * [$m getHeight] / $dbu / $dbu}]
  if {[$m isBlock]} {
    incr n_macro
    set a_macro [expr {$a_macro + $a}]
    set name [$m getName]
    if {![info exists masters($name)]} {
      set masters($name) 0
    }
    incr masters($name)
  } elseif {[regexp {^(FILLER|DECAP|TAPCELL)} [$m getName]]} {
    incr n_phys
  } else {
    incr n_std
    set a_std [expr {$a_std + $a}]
  }
}
set fh [open $od_out/timing.rpt a]
puts $fh ""
puts $fh [format "size: %d standard cells, %.1f um2; %d macros, %.1f um2" $n_std $a_std \
           $n_macro $a_macro]
foreach name [lsort [array names masters]] {
  puts $fh "  macro $name: $masters($name)"
}
close $fh
od_line $sum "std_cells $n_std"
od_line $sum "physical_cells $n_phys"
od_line $sum "std_area_um2 [format %.1f $a_std]"
od_line $sum "macros $n_macro"
od_line $sum "macro_area_um2 [format %.1f $a_macro]"
foreach name [lsort [array names masters]] {
  od_line $sum "macro_$name $masters($name)"
}

close $sum
report_cell_usage -file $od_out/cell_usage.rpt
puts "report: $od_out/timing.rpt"
