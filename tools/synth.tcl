lassign $argv build out threads top sdc
if {$top eq ""} {
  set top sct_core
}
set root [file normalize [file join [file dirname [info script]] ..]]
if {$sdc eq ""} {
  set sdc $root/syn/sct_core.sdc
}
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set units {sct_dispatch sct_fetch sct_converge sct_sched sct_opc sct_alu sct_fma sct_sfu sct_lsu sct_l1d sct_regs}
set macros {fakeram7_64x256 fakeram7_256x256 fakeram7_256x32}

proc file_list {list} {
  set dir [file dirname $list]
  set files {}
  foreach word [split [string trim [read [set f [open $list]]]] "\n"] {
    set word [string trim $word]
    if {$word eq "" || [string match "#*" $word] || [string match "//*" $word]} continue
    if {[string match "-F *" $word]} {
      lappend files {*}[file_list [file join $dir [string trim [string range $word 3 end]]]]
    } else {
      lappend files [file join $dir $word]
    }
  }
  close $f
  return $files
}

# LIBRARIES
# Standard cells come first because the first library sets the units.
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# DESIGN
foreach macro $macros {
  read_rtl -blackbox $macro
}
read_rtl -top $top -ignore_assertions [file_list $root/rtl/sct_$build.f]
if {$top eq "sct_core"} {
  set_keep_hierarchy $units
}
set_reset_inputs rst_ni
set_design_rules -same_polarity
set_layout_estimate -figures {wires 1.5 wire_lag 0.7 latency_buffers 2.6 latency_growth 0.3}
read_sdc $sdc

# A unit alone keeps its stages for the equivalence check of its layout.
if {$top eq "sct_core"} {
  synthesize
} else {
  synthesize -stages $out/stages
}
write_netlist $out/$top.v

# REPORTS
report_results > $out/results.txt
report_memories > $out/memories.txt
source [file join [file dirname [info script]] synth_reports.tcl]
