# Thyone-PET clock and I/O constraints

# Leave out current_design, so the file constrains whichever design is linked,
# the top or a unit wrapper.

# Keep the name clk_period, because the flow reads the period for abc from it.
set clk_period 2604
set input_max [expr {$clk_period * 0.30}]
set input_min [expr {$clk_period * 0.05}]
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {$clk_period * 0.05}]

# Core clock
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port drive and load
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Input and output delays
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
