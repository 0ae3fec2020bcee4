# hold repair past the flow's buffer cap
# The flow stops hold repair at a fifth of the cell count. A unit whose wide
# input buses reach registers directly can need more, so hold is repaired
# once more with a higher cap, to the same margin as the flow's own repair.
set hold_margin 0
if { [info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne "" } {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
estimate_parasitics -placement
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 60
detailed_placement
check_placement -verbose
