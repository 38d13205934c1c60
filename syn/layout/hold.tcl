# Hook after clock tree synthesis: finish the hold repair that the step stops at 20 % more buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
