# Hook after the final report: worst slack per corner, signal nets without wires, hold buffers.
set out [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  puts $out [format "corner %s setup %.2f hold %.2f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {[$net getSigType] eq "SIGNAL" && $pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

# Hold repair names its buffers hold<n>.
set hold 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold
  }
}
puts $out "hold_buffers $hold"
close $out

# CLOCK TREE
# Latency and skew per corner, and the worst port paths, whose launch or capture shows the
# clock arrival that the port delays follow.
set clock_report $::env(REPORTS_DIR)/6_clock.rpt
source [file join [file dirname [info script]] ports.tcl]
lassign [register_clock_extremes] early late
set out [open $clock_report w]
puts $out "earliest register clock [get_full_name $early], latest [get_full_name $late]"
close $out
foreach corner $::env(CORNERS) {
  report_clock_latency -corner $corner >> $clock_report
  report_clock_skew -setup -corner $corner >> $clock_report
  report_clock_skew -hold -corner $corner >> $clock_report
  report_checks -path_delay min -corner $corner -from [all_inputs -no_clocks] >> $clock_report
  report_checks -path_delay max -corner $corner -from [all_inputs -no_clocks] >> $clock_report
  report_checks -path_delay min -corner $corner -to [all_outputs] >> $clock_report
  report_checks -path_delay max -corner $corner -to [all_outputs] >> $clock_report
}
