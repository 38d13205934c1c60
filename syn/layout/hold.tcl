# Hook after clock tree synthesis, whose own repair is skipped: reference the port delays to the
# built tree first, then repair setup and hold against them.
source [file join [file dirname [info script]] ports.tcl]
reference_port_delays

set before [llength [get_cells -quiet hold*]]
repair_timing_helper

# Finish the hold repair that the step stops at 20 % more buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -warn_on_max_buffer_count
detailed_placement
check_placement
puts "hold buffers after clock tree synthesis: [expr {[llength [get_cells -quiet hold*]] - $before}]"
