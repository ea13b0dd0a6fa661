# Hold repair after the clock tree

# Repair hold again with room for more buffers than the flow's own repair allows
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
