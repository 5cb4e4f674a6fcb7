# Hold repair after the clock tree, with room for as many buffers as the
# unit has cells. An input with its 40 ps minimum delay that goes straight
# into a register needs about 100 ps more once the clock tree is in, and the
# flow's own repair stops at a fifth of the design.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
