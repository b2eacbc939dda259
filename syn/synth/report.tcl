# Cell counts, area and setup timing of a synthesized netlist (OpenSTA)

set top $::env(DCT_TOP)
set out_dir $::env(DCT_OUT_DIR)
set sdc_file [file join [file dirname [info script]] .. dct_top.sdc]

# Every section must produce its figures. A Tcl error anywhere ends the run
# with a nonzero status, so make never reports a partial result as done.
proc section {title body} {
  puts "\n== $title"
  if {[catch {uplevel 1 $body} message]} {
    puts "report: section '$title' failed: $message"
    exit 1
  }
}

proc base_name {name} {
  regsub -all {\[[0-9]+\]} $name {} name
  regsub -all {\$_[A-Z0-9_]+_} $name {} name
  regsub {/[A-Za-z0-9_]+$} $name {} name
  return $name
}

proc unit_of {name} {
  set parts [split $name /]
  if {[llength $parts] > 1} {
    return [lindex $parts 0]
  }
  return "(top)"
}

proc ps {value} {
  return [format %.0f $value]
}

# The ASAP7 libraries put timing groups on output ports, which is harmless
suppress_msg 1212

section "design" {
  foreach lib $::env(DCT_LIBS) {
    read_liberty $lib
  }
  foreach netlist $::env(DCT_NETLIST) {
    read_verilog $netlist
  }
  link_design $top
  read_sdc $sdc_file
  if {[llength [get_clocks clk]] != 1} {
    error "no clock clk"
  }
  puts "$top: [join $::env(DCT_NETLIST) {, }]"
  set period [ps [get_property [get_clocks clk] period]]
  puts "clock clk $period ps, ASAP7 slow corner, no wire load"
}

section "cells and area" {
  set unit_names {}
  foreach inst [get_cells -hierarchical *] {
    if {[get_property $inst is_hierarchical]} {
      continue
    }
    set libcell [get_property $inst liberty_cell]
    if {$libcell eq ""} {
      error "[get_full_name $inst] has no Liberty cell ([get_property $inst ref_name])"
    }
    set unit [unit_of [get_full_name $inst]]
    if {![info exists cells($unit)]} {
      lappend unit_names $unit
      set cells($unit) 0
      set area($unit) 0.0
      set flops($unit) 0
      set macros($unit) 0
    }
    set ref [get_property $inst ref_name]
    incr cells($unit)
    set area($unit) [expr {$area($unit) + [get_property $libcell area]}]
    if {[regexp {^(DFF|ASYNC_DFF)} $ref]} {
      incr flops($unit)
    } elseif {[regexp {^fake} $ref]} {
      incr macros($unit)
    }
  }
  if {$unit_names eq ""} {
    error "no cells"
  }

  set total_cells 0
  set total_area 0.0
  set total_flops 0
  set total_macros 0
  set table [open $out_dir/cells.txt w]
  set line [format "%-16s %-16s %9s %9s %7s %12s" instance module cells flops macros "area um2"]
  puts $line
  puts $table $line
  foreach unit [lsort $unit_names] {
    set module ""
    if {$unit ne "(top)"} {
      regsub {\$.*} [get_property [get_cells $unit] ref_name] {} module
    }
    set line [format "%-16s %-16s %9d %9d %7d %12.1f" $unit $module \
      $cells($unit) $flops($unit) $macros($unit) $area($unit)]
    puts $line
    puts $table $line
    incr total_cells $cells($unit)
    incr total_flops $flops($unit)
    incr total_macros $macros($unit)
    set total_area [expr {$total_area + $area($unit)}]
  }
  set line [format "%-16s %-16s %9d %9d %7d %12.1f" total $top \
    $total_cells $total_flops $total_macros $total_area]
  puts $line
  puts $table $line
  close $table
}

# Slew and capacitance limits are only met after buffering in placement, so
# their violations are counted here and listed in a file.
section "constraint checks" {
  check_setup -verbose -no_clock -loops -generated_clocks
  report_check_types -max_slew -max_capacitance -violators > $out_dir/design_rules.txt
  set handle [open $out_dir/design_rules.txt r]
  set violations [regexp -all {VIOLATED} [read $handle]]
  close $handle
  puts "slew and capacitance violations before buffering: $violations pins"
}

section "setup at the slow corner" {
  set worst_setup [get_property [lindex [find_timing_paths -path_delay max] 0] slack]
  if {$worst_setup eq ""} {
    error "no constrained setup path"
  }
  set worst_hold [get_property [lindex [find_timing_paths -path_delay min] 0] slack]
  set failing [llength [find_timing_paths -path_delay max -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]]
  puts "worst setup slack [ps $worst_setup] ps"
  puts "total negative slack [ps [total_negative_slack -max]] ps"
  puts "failing endpoints $failing"
  puts "worst hold slack [ps $worst_hold] ps (ideal clock)"
}

# Endpoints are the data pins of flops and macros and the output ports
section "worst slack per unit" {
  set endpoints [concat [get_pins [all_registers -data_pins]] [get_ports [all_outputs]]]
  foreach pin $endpoints {
    set slack [get_property $pin slack_max]
    if {$slack eq "" || [string match *INF* $slack]} {
      continue
    }
    set unit [unit_of [get_full_name $pin]]
    if {![info exists unit_worst($unit)] || $slack < $unit_worst($unit)} {
      set unit_worst($unit) $slack
      set unit_pin($unit) $pin
    }
    if {![info exists unit_failing($unit)]} {
      set unit_failing($unit) 0
    }
    if {$slack < 0} {
      incr unit_failing($unit)
    }
  }

  set table [open $out_dir/unit_slack.txt w]
  set line [format "%-16s %9s %9s  %s -> %s" instance "slack ps" failing start end]
  puts $line
  puts $table $line
  foreach unit [lsort $unit_names] {
    if {![info exists unit_worst($unit)]} {
      set line [format "%-16s %9s" $unit "no path"]
    } else {
      set path [lindex [find_timing_paths -path_delay max -to $unit_pin($unit)] 0]
      set line [format "%-16s %9s %9d  %s -> %s" $unit [ps $unit_worst($unit)] \
        $unit_failing($unit) [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
    puts $line
    puts $table $line
  }
  close $table
}

section "10 worst paths" {
  set paths [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1]
  foreach path $paths {
    puts [format "%7s  %s -> %s" [ps [get_property $path slack]] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -fields {hierarchical_pins fanout cap slew} -digits 1 > $out_dir/worst_paths.txt
}

# Failing paths grouped by register, so one bus shows up once
section "failing paths by register" {
  set paths [find_timing_paths -path_delay max -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
  set groups {}
  foreach path $paths {
    set start [base_name [get_full_name [get_property $path startpoint]]]
    set end [base_name [get_full_name [get_property $path endpoint]]]
    set key [list $start $end]
    if {[dict exists $groups $key]} {
      dict set groups $key count [expr {[dict get $groups $key count] + 1}]
    } else {
      set levels [expr {[llength [get_property $path points]] / 2 - 1}]
      dict set groups $key [dict create slack [get_property $path slack] count 1 levels $levels]
    }
  }
  set rows {}
  dict for {key group} $groups {
    lappend rows [list [dict get $group slack] [dict get $group count] [dict get $group levels] {*}$key]
  }

  set table [open $out_dir/failing_paths.txt w]
  puts $table [format "%-16s %8s %6s %6s  %s -> %s" unit "slack ps" paths levels start end]
  set shown 0
  foreach row [lsort -real -index 0 $rows] {
    lassign $row slack count levels start end
    set line [format "%-16s %8s %6d %6d  %s -> %s" [unit_of $end] [ps $slack] $count $levels $start $end]
    puts $table $line
    if {$shown < 40} {
      puts $line
      incr shown
    }
  }
  close $table
  puts "[llength $rows] register pairs fail, listed in $out_dir/failing_paths.txt"
}

if {$worst_setup < 0} {
  puts "\nsynth: setup not met at $period ps"
  exit 1
}
puts "\nsynth: setup met at $period ps"
