# CELLS BY UNIT
set usage [dict create]
set instances [dict create]
set barrier_flops 0
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set ref [get_property $cell ref_name]
  if {![regexp {^((?:g_part\[[0-9]+\]\.)?u_[a-z_0-9]+)[./]} $name -> inst]} {
    set inst top
  }
  dict incr usage "$inst $ref"
  dict set instances $inst 1
  if {[regexp {u_converge[./](part_q|arrive_q)\[} $name] && [string match *DFF* $ref]} {
    incr barrier_flops
  }
}

set f [open $out/cells.tsv w]
puts $f "barrier_flops\t$barrier_flops"
dict for {key count} $usage {
  lassign $key inst ref
  puts $f "cell\t$inst\t$ref\t$count\t[get_property [lindex [get_lib_cells */$ref] 0] area]"
}
close $f

# PATHS BY UNIT
report_worst_slack -max > $out/worst.txt
report_checks -path_count 20 > $out/paths.txt
foreach inst [lsort [dict keys $instances]] {
  if {$inst eq "top"} continue
  set f [open $out/paths.txt a]
  puts $f "### unit $inst"
  close $f
  set pattern [string map {[ \\[ ] \\]} $inst]
  report_checks -path_count 5 -to [get_cells -quiet [list $pattern/* $pattern.*]] >> $out/paths.txt
}
