# CLOCK
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk_i]

# IO BUDGET
# Every data input comes from a flop on the same clock and every output goes to one, so
# each side gets a fifth of the period for clock-to-output, setup and wiring. The minimum
# delays stand for the fastest such flop with no wire between.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max [expr {0.2 * $clk_period}] $data_inputs
set_input_delay -clock clk -min 0.1 $data_inputs
set_output_delay -clock clk -max [expr {0.2 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0.0 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.006 [all_outputs]

# RESET
# rst_ni is asynchronous and is not timed before placement, because the reset tree is
# unbuffered until then. Recovery and removal are checked after clock tree synthesis.
set_false_path -from [get_ports rst_ni]
