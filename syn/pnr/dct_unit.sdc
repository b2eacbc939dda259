# Constraints of every dct unit in make pnr (ASAP7 units: ps)

set clk_period 2777
create_clock -name clk -period $clk_period [get_ports clk]

# Port delays
# Each port leaves 30% of the period to the logic in the neighbouring unit, so
# a path straight through a unit keeps 40%. The minimum input delay stands for
# the fast clock-to-output of a sending flop, and the minimum output delay of 0
# for a receiving flop right behind the port.
set io_max_delay [expr {0.3 * $clk_period}]
set input_min_delay 20
set output_min_delay 0

# Neighbour clock
# The flops on the far side of a port sit behind their own unit's clock tree,
# and a balanced top-level tree gives them about the insertion delay of ours.
# We therefore time every port from the clock at one of our own flops
# (-reference_pin), which follows the tree at every corner once the clock is
# propagated and is the ideal edge before that. Timed from the ideal clock, a
# port-to-flop path lost the whole insertion delay on hold, and a
# flop-to-port path was charged the tree on one end only.
set reference_flop ""
foreach flop [get_cells -hierarchical -filter "ref_name =~ DFF*"] {
  if { $reference_flop == "" || [get_full_name $flop] < [get_full_name $reference_flop] } {
    set reference_flop $flop
  }
}
set reference_pin [get_pins -of_objects $reference_flop -filter "name == CLK"]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max_delay -clock clk -reference_pin $reference_pin $inputs
set_input_delay -min $input_min_delay -clock clk -reference_pin $reference_pin $inputs
set_output_delay -max $io_max_delay -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_min_delay -clock clk -reference_pin $reference_pin [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
