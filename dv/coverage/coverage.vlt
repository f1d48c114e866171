`verilator_config
// Only rtl/ is measured, so the testbench and the simulator library stay uninstrumented
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "*/verilated_std.sv"
