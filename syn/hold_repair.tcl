# The stock repair after the clock tree stops when its hold buffers reach a fifth of the
# instance count. A processor with thousands of port bits needs more than that for its input
# paths alone, because the port budgets count from a neighbour on the same clock tree, so the
# repair is run again here with a higher limit. Setup slack is still protected.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
