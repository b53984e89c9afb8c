# Reference register of a unit's port delays

# Clock pins of the flops at the unit's ports
# These are the flops that the paths from the inputs end at and those that
# the paths to the outputs start from, one path to each endpoint. The reset
# ends at a recovery check of every flop, so those endpoints are left out.
# Macro clock pins are not named CLK and stay out too.
proc port_register_clocks {} {
  set async_pins [dict create]
  foreach pin [all_registers -async_pins] {
    dict set async_pins [get_full_name $pin] 1
  }
  set clocks [dict create]
  set inputs [all_inputs -no_clocks]
  if {[llength $inputs] > 0} {
    foreach end [find_timing_paths -from $inputs -path_delay max -group_path_count 10000000 \
                   -endpoint_path_count 1] {
      if {[dict exists $async_pins [get_full_name [get_property $end endpoint]]]} {
        continue
      }
      set pin [get_property $end endpoint_clock_pin]
      if {$pin ne "" && [string match */CLK [get_full_name $pin]]} {
        dict set clocks [get_full_name $pin] 1
      }
    }
  }
  foreach end [find_timing_paths -to [all_outputs] -path_delay max -group_path_count 10000000 \
                 -endpoint_path_count 1] {
    set pin [get_property $end startpoint]
    if {[get_property $pin is_register_clock] && [string match */CLK [get_full_name $pin]]} {
      dict set clocks [get_full_name $pin] 1
    }
  }
  return [lsort [dict keys $clocks]]
}

# Clock arrival at a pin, early and late, at one corner
proc clock_arrival {pin corner} {
  set report [file join $::env(OBJECTS_DIR) arrival.txt]
  report_arrival -scene $corner -digits 4 [get_pins $pin] > $report
  set stream [open $report r]
  set text [read $stream]
  close $stream
  if {[regexp {\^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late]} {
    return [list $early $late]
  }
  return {}
}

# Pin that the port delays count from, or nothing on the ideal clock
proc reference_pin {sdc_file} {
  set stream [open $sdc_file r]
  set text [read $stream]
  close $stream
  set pins [lsort -unique [regexp -all -inline {\-reference_pin \[get_pins \{[^\}]+\}\]} $text]]
  if {[llength $pins] > 1} {
    error "port delays count from [llength $pins] reference pins"
  }
  if {[llength $pins] == 0} {
    return ""
  }
  regexp {\{([^\}]+)\}} [lindex $pins 0] -> pin
  return $pin
}
