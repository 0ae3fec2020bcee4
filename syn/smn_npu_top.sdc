# times in ps, capacitances in fF (ASAP7 standard-cell units)

set clock_period 2500
set io_max_share 0.30
set io_min_in_delay 30
set io_min_out_delay 0

# clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set io_max_delay [expr {$clock_period * $io_max_share}]

# tree reference of the minimum input delay
# Inputs are launched after the earliest rising clock arrival at the unit's
# own registers, at each corner, since a virtual clock's latency is dropped
# once the tree is built. The timer keeps one reference pin for both delays
# of a port and clock edge, so the minimum is given against the falling edge,
# less half a period, and the maximum keeps its ideal launch. Any register
# serves until the tree exists. Layout then gives the minimum again from a
# leaf of the tree, less that leaf's lag behind the earliest rising arrival.
set tree_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
set half_period [expr {$clock_period / 2.0}]

# input delays
# rst_n is a synchronous reset and reaches register data pins only, so it
# is timed like any other input
set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min [expr {$io_min_in_delay - $half_period}] -clock clk -clock_fall \
  -reference_pin $tree_pin -add_delay $data_inputs

# output delays
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_out_delay -clock clk [all_outputs]

# port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
