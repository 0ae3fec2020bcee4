# hold repair past the flow's buffer cap
# The flow stops hold repair at a fifth of the cell count. A unit whose wide
# input buses reach registers directly can need more, so hold is repaired
# once more with a higher cap.
estimate_parasitics -placement
repair_timing -hold -max_buffer_percent 60
detailed_placement
check_placement -verbose
