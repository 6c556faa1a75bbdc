# HOLD REPAIR WITH A LARGER BUFFER BUDGET
# The flow's own repair after the clock tree stops at a buffer count set by
# the unit's size. A unit with thousands of input bits needs several hold
# buffers on each of them, so the repair is run again with the budget of
# TMO_HOLD_BUFFER_PERCENT and the cells are legalized.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(TMO_HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement -verbose
