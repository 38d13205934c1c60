# Hook after the final report: worst slack per corner and signal nets without wires.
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
close $out
