# Port delays against the clock of the unit's own registers

proc register_clock_pins {} {
  set pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![get_property [get_cells -of_objects $pin] is_memory]} {
      lappend pins $pin
    }
  }
  return $pins
}

# Earliest and latest register clock pin, over all corners
proc register_clock_extremes {} {
  set early ""
  set late ""
  foreach pin [register_clock_pins] {
    set soon [get_property $pin arrival_min_rise]
    set last [get_property $pin arrival_max_rise]
    if {$early eq "" || $soon < $early_time} {
      set early $pin
      set early_time $soon
    }
    if {$late eq "" || $last > $late_time} {
      set late $pin
      set late_time $last
    }
  }
  if {$early eq ""} {
    error "no register clock pin to time the ports against"
  }
  return [list $early $late]
}

# The registers that drive the inputs and load the outputs sit in other units on the same tree.
# Before the tree is built every clock pin is ideal, so the SDC gives the delays against the clock
# edge. Once it is built, each delay is taken from the clock arrival at one of our own registers,
# at each corner: the earliest for the input minimum and the output maximum, the latest for the
# input maximum and the output minimum. A launching or capturing register elsewhere then counts as
# early or late as this tree allows, and no hold cell pays for an ideal edge that no register sees.
proc reference_port_delays {} {
  lassign [register_clock_extremes] early late
  set early_name [get_full_name $early]
  set late_name [get_full_name $late]

  set file [file tempfile sdc]
  close $file
  write_sdc $sdc
  set lines [split [read [set file [open $sdc]]] "\n"]
  close $file
  file delete $sdc

  set delays {}
  set clocks {}
  foreach line $lines {
    if {![regexp {^set_(input|output)_delay .* -(min|max) } $line -> direction bound]} {
      continue
    }
    if {![regexp {\-clock \[get_clocks \{([^\}]*)\}\]} $line -> clock]} {
      error "port delay without a clock: $line"
    }
    if {$clock ni $clocks} {
      lappend clocks $clock
    }
    if {[string match "* -reference_pin *" $line]} {
      regsub { -reference_pin \[get_pins \{[^\}]*\}\]} $line "" line
    }
    if {($direction eq "input") == ($bound eq "min")} {
      set pin $early_name
    } else {
      set pin $late_name
    }
    if {![regsub {(\[get_ports .*\])$} $line "-reference_pin \[get_pins {$pin}\] \\1" line]} {
      error "port delay not understood: $line"
    }
    lappend delays $line
  }
  if {$delays eq ""} {
    error "no port delays to reference"
  }

  foreach clock $clocks {
    unset_input_delay -clock [get_clocks $clock] [all_inputs -no_clocks]
    unset_output_delay -clock [get_clocks $clock] [all_outputs]
  }
  foreach line $delays {
    eval $line
  }
  puts "port delays: [llength $delays] against $early_name (early) and $late_name (late)"
}
