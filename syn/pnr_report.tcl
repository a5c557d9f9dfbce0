# Omaha-DSP layout report (make pnr): the figures of the release check for one routed unit,
# read from the flow's results and reports, run inside the ORFS environment through the flow's
# `run` target (syn/syn.mk). Writes $OD_OUT/summary.txt ("key value" lines) and
# $OD_OUT/paths.rpt (the worst setup and hold path of each corner, full). Fails (exit 1) when a
# result, a report or a figure is missing or cannot be read.
# Environment: OD_ODB (6_final.odb), OD_SPEF, OD_SDC (6_final.sdc), OD_DRC (5_route_drc.rpt),
# OD_OUT, OD_START (epoch seconds of the start of the flow; the run time ends with the final
# database), OD_CORNERS (WC BC).
proc od_fail {msg} {
  puts "pnr_report: $msg"
  exit 1
}
foreach v {OD_ODB OD_SPEF OD_SDC OD_DRC OD_OUT OD_START OD_CORNERS} {
  if {![info exists ::env($v)] || $::env($v) eq ""} {
    od_fail "$v not set"
  }
}
foreach f [list $::env(OD_ODB) $::env(OD_SPEF) $::env(OD_SDC) $::env(OD_DRC)] {
  if {![file exists $f]} {
    od_fail "missing $f"
  }
}
set corners $::env(OD_CORNERS)
file mkdir $::env(OD_OUT)
set sum [open $::env(OD_OUT)/summary.txt w]

read_db $::env(OD_ODB)
define_corners {*}$corners
foreach c $corners {
  foreach lib $::env(${c}_LIB_FILES) {
    read_liberty -corner $c $lib
  }
}
read_sdc $::env(OD_SDC)
read_spef $::env(OD_SPEF)
set_propagated_clock [all_clocks]

# Setup and hold per corner: worst slack and its path (start -> end)
sta::redirect_file_begin $::env(OD_OUT)/paths.rpt
foreach c $corners {
  foreach {kind delay} {setup max hold min} {
    set pe [find_timing_paths -path_delay $delay -scenes $c -group_path_count 1 -sort_by_slack]
    if {[llength $pe] == 0} {
      sta::redirect_file_end
      od_fail "no $kind path at $c"
    }
    set pe [lindex $pe 0]
    set path "[get_full_name [get_property $pe startpoint]] ->\
      [get_full_name [get_property $pe endpoint]]"
    puts $sum "wns_${kind}_$c [format %.1f [get_property $pe slack]]"
    puts $sum "path_${kind}_$c $path"
    puts "$kind at $c"
    sta::report_path_ends [list $pe]
  }
}
sta::redirect_file_end

# Routed nets: every signal net of two or more pins must have a wire
set block [ord::get_db_block]
set n_nets 0
set n_open 0
set n_std 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr n_nets
  if {[$net getWire] eq "NULL"} {
    incr n_open
  }
}
foreach inst [$block getInsts] {
  set m [$inst getMaster]
  if {![$m isBlock] && ![regexp {^(FILLER|DECAP|TAPCELL)} [$m getName]]} {
    incr n_std
  }
}
puts $sum "signal_nets $n_nets"
puts $sum "unrouted_nets $n_open"
puts $sum "std_cells $n_std"

# Router DRC: the detailed router's final report; one "violation type" line per violation
set fh [open $::env(OD_DRC) r]
set n_drc [regexp -all -line {violation type} [read $fh]]
close $fh
puts $sum "drc_violations $n_drc"
puts $sum "run_time_s [expr {[file mtime $::env(OD_ODB)] - $::env(OD_START)}]"
close $sum
puts "pnr_report: $::env(OD_OUT)/summary.txt"
