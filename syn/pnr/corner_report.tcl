# Worst setup and hold path at every corner, and unrouted nets, of the routed
# unit with its extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Cells on a path between its start and end register. A pin name with a
# slash belongs to an instance, and a path starts and ends at a register pin
# or a port.
proc logic_levels { points } {
  set cells {}
  foreach pin $points {
    set name [get_full_name $pin]
    set slash [string last "/" $name]
    if { $slash >= 0 } {
      lappend cells [string range $name 0 [expr {$slash - 1}]]
    }
  }
  set levels [llength [lsort -unique $cells]]
  foreach end [list [lindex $points 0] [lindex $points end]] {
    if { [string first "/" [get_full_name $end]] >= 0 } {
      incr levels -1
    }
  }
  return $levels
}

set report [open $::env(REPORTS_DIR)/6_dct_corners.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $min_max -corner $corner -sort_by_slack] 0]
    if { $path == "" } {
      puts $report "$check $corner no_path"
      continue
    }
    # the path lists its pins from the end back to the start
    set points [lreverse [[$path path] pins]]
    puts $report [format "%s %s slack %s start %s end %s levels %d" $check $corner \
      [sta::format_time [$path slack] 1] \
      [get_full_name [lindex $points 0]] [get_full_name [lindex $points end]] \
      [logic_levels $points]]
  }
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report

# Worst paths in full for the reader
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded
  report_checks -path_delay min -corner $corner -format full_clock_expanded
}
