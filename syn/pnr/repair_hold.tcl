# the 50 ps clock uncertainty asks for delay on nearly every path between two flops, more than the
# flow's limit of buffers for the hold repair after the clock tree, so the repair goes on here
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
