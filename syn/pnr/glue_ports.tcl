# Black-box children of a layout unit become ports of the unit
#
# The flow runs this in its canonicalize step (SYNTH_CANONICALIZE_TCL). The
# Verilog reader of OpenROAD stops on a parameterized black-box instance, so we
# remove the instances and lay out the unit's own logic alone. The clock and
# reset pins of the children are dropped, so no clock tree branch ends at a port.

set top $::env(DESIGN_NAME)
set list_file $::env(RESULTS_DIR)/1_0_glue_ports.txt

proc port_names { top list_file } {
  tee -q -o $list_file select -list $top/i:* $top/o:*
  set names {}
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if { [string match "$top/*" $line] } {
      lappend names [string range $line [string length "$top/"] end]
    }
  }
  close $channel
  return $names
}

set unit_ports [port_names $top $list_file]

set boxes {}
foreach module $::env(SYNTH_BLACKBOXES) {
  lappend boxes $top/t:$module
}
if { [catch { select -assert-min 1 {*}$boxes }] } {
  error "glue_ports: no instance of $::env(SYNTH_BLACKBOXES) in $top"
}
expose -evert {*}$boxes

# Plain names for the new ports, then no clock or reset pins
set new_ports [port_names $top $list_file]
set dropped {}
yosys cd $top
foreach name $new_ports {
  if { [lsearch -exact $unit_ports $name] >= 0 } {
    continue
  }
  set plain [string trim [regsub -all {[^A-Za-z0-9_]+} $name _] _]
  yosys rename $name $plain
  if { [lindex [split $name .] end] in {clk rst_n} } {
    lappend dropped $plain
  }
}
yosys cd ..
foreach plain $dropped {
  delete -port $top/w:$plain
}
