# hold repair past the flow's buffer cap
# Wide input buses reach registers directly, with a minimum input delay of 0
# against a clock tree of about 200 ps, so they need more hold buffers than
# the flow's cap of a fifth of the cell count allows.
estimate_parasitics -placement
repair_timing -hold -max_buffer_percent 60
detailed_placement
check_placement -verbose
