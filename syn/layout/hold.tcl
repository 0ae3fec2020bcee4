source [file join [file dirname [info script]] input_launch.tcl]

set hold_margin 0
if { [info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne "" } {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
estimate_parasitics -placement

# minimum input delays on the built tree
# The SDC counts them from the first register that it finds, which can lie
# anywhere in the tree, and the falling edge there comes later than the
# rising one. They are given again here from the pin that tree_reference
# picks, less its shift and a margin, so every input is launched no later
# than the offset after the earliest rising arrival of the unit at each
# corner.
set corners $::env(CORNERS)
set reference [tree_reference $corners]
set period [get_property [get_clocks clk] period]
set launch_margin 0
if { [info exists ::env(INPUT_LAUNCH_MARGIN)] && $::env(INPUT_LAUNCH_MARGIN) ne "" } {
  set launch_margin $::env(INPUT_LAUNCH_MARGIN)
}
set shift [expr {ceil(([dict get $reference shift] + $launch_margin) * 10) / 10.0}]
set offset [launch_offset]
set data_inputs [all_inputs -no_clocks]
unset_input_delay -min -clock clk -clock_fall $data_inputs
set_input_delay -min [expr {$offset - $period / 2.0 - $shift}] -clock clk -clock_fall \
  -reference_pin [dict get $reference pin] -add_delay $data_inputs
puts "input launch: reference [get_full_name [dict get $reference pin]], shift $shift ps"
foreach corner $corners {
  puts [format "input launch %s: %.3f ps, earliest rising arrival %.3f ps, fall at the reference %.3f ps" \
    $corner [input_launch $corner] [dict get $reference earliest $corner] \
    [dict get $reference fall $corner]]
}

# hold repair past the flow's buffer cap
# The flow stops hold repair at a fifth of the cell count. A unit whose wide
# input buses reach registers directly can need more, so hold is repaired
# once more with a higher cap, to the same margin as the flow's own repair.
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 60
detailed_placement
check_placement -verbose
