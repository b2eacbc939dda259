# Constraints of every dct unit in make pnr (ASAP7 units: ps)

set clk_period 2780
create_clock -name clk -period $clk_period [get_ports clk]

# Port delays
# Each port leaves 30% of the period to the logic in the neighbouring unit, so
# a path straight through a unit keeps 40%. The minimum input delay stands for
# the fast clock-to-output of a sending flop, and the minimum output delay of 0
# for a receiving flop right behind the port.
set io_max_delay [expr {0.3 * $clk_period}]
set input_min_delay 20
set output_min_delay 0

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max_delay -clock clk $inputs
set_input_delay -min $input_min_delay -clock clk $inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
