# CLOCK
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk_i]

# IO BUDGET
# Every input comes from a flop on the same clock and every output goes to one, so each
# side gets a fifth of the period for clock-to-output, setup and wiring. The minimum
# delays stand for the fastest such flop with no wire between. rst_ni is timed as data,
# because a unit receives it from the reset synchronizer flop, and at the top it reaches
# only the synchronizer.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max [expr {0.2 * $clk_period}] $inputs
set_input_delay -clock clk -min 0.1 $inputs
set_output_delay -clock clk -max [expr {0.2 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0.0 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.006 [all_outputs]
