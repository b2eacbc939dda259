# dct_top constraints before placement (ASAP7 units: ps)

set clk_period 2777
set io_max_delay [expr {0.3 * $clk_period}]
set io_min_delay 0

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $io_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The reset tree is not buffered until placement, so we time data pins only.
# The reset port and every asynchronous set and reset pin are cut here.
set_false_path -from [get_ports rst_n]
set_false_path -to [get_pins -quiet -hierarchical */SETN]
set_false_path -to [get_pins -quiet -hierarchical */RESETN]
