# Hold repair after the clock tree

# Repair hold again with room for more buffers. The clock uncertainty applies to
# hold too, so most short paths need padding at the fast corner, and the flow's own
# repair stops at its buffer limit first.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
