# Elaboration check: no latch, logic loop, undriven or multiply driven net
yosys -import

set filelist $::env(DCT_FILELIST)
set out_dir $::env(DCT_OUT_DIR)
set top $::env(DCT_TOP)
set params {}
foreach assignment $::env(DCT_PARAMS) {
  lappend params -G $assignment
}

read_slang -D DCT_ASAP7_MACROS syn/dct_fakeram_blackbox.sv -f $filelist --top $top {*}$params
hierarchy -check -top $top
yosys proc
flatten
check -assert -nolatches

# read_slang turns a nested if, a unique case or an indexed write into a mux
# with an x on a branch or bit that is never selected. opt_muxtree removes the
# unreachable branches and opt_expr -mux_undef takes the other input where a
# mux input is x, as synthesis would, so an x that is left reaches real logic.
# A variable that nothing drives still shows, because it reaches more than
# muxes, and Verilator's UNDRIVEN in make lint reports it as well.
opt_muxtree
opt_expr -mux_undef
opt_clean

# Undriven variables
# read_slang drives a variable that nothing assigns with the constant x, which
# check does not report. We treat any x reaching a cell or wire as undriven,
# so don't-care defaults in the RTL must use a real value. The clock of an
# asynchronous memory read port is x by construction and is skipped.
write_rtlil $out_dir/$top.il
set handle [open $out_dir/$top.il r]
set undriven 0
set block ""
set connections {}
set flagged 0
while {[gets $handle line] >= 0} {
  set line [string trim $line]
  if {[regexp {^(cell|module) } $line]} {
    set block $line
    set connections {}
    set flagged 0
  }
  if {[regexp {^connect } $line]} {
    lappend connections $line
    set memory_clock [expr {[regexp {^cell \$mem} $block] && [regexp {^connect \\CLK } $line]}]
    # An indexed write becomes a $bwmux whose B input is x on the bits that its
    # select never picks, and an indexed read a $shiftx with x past the end
    set indexed [regexp {^cell \$(bwmux|shiftx) } $block]
    if {!$memory_clock && !$indexed && [regexp {\m[0-9]+'[01xz]*x[01xz]*\M} $line]} {
      set flagged 1
      incr undriven
    }
  }
  if {$line eq "end" && $flagged} {
    puts "undriven: $block: [join $connections {; }]"
    set flagged 0
  }
}
close $handle
if {$undriven > 0} {
  error "elab: $undriven connections carry an undriven (x) value"
}
puts "elab: $top ($filelist, $::env(DCT_PARAMS)) has no latch, loop, undriven or multiply driven net"
