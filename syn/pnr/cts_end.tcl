# The clock tree step stops hold repair at a fifth of the instance count,
# which is short of a unit whose register loops nearly all miss hold at the
# fast corner, so hold is repaired again without that cap.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
