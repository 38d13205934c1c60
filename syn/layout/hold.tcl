# Hook after clock tree synthesis: finish the hold repair that the step stops at 20 % more buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -warn_on_max_buffer_count
detailed_placement
check_placement
