# times in ps, capacitances in fF (ASAP7 standard-cell units)

set clock_period 2500
set io_max_share 0.30
set io_min_delay 0

# clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set io_max_delay [expr {$clock_period * $io_max_share}]

# input delays
# rst_n is a synchronous reset and reaches register data pins only, so it
# is timed like any other input
set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $io_min_delay -clock clk $data_inputs

# output delays
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]

# port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
