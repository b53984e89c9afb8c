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

# Move every port delay to the median flop at the ports
# The flop nearest the middle of the flops at the ports at both corners is
# taken, and every delay of a port goes and comes back with the new pin,
# because removing one removes all of that port's delays on the clock.
# Returns 1 when the reference moved.
proc move_to_median_register {} {
  set sdc_file [file join $::env(OBJECTS_DIR) reference_move.sdc]
  write_sdc -no_timestamp $sdc_file
  set current [reference_pin $sdc_file]
  if {$current eq ""} {
    return 0
  }
  set flops [port_register_clocks]
  set count [llength $flops]
  if {$count == 0} {
    error "no flop at the ports of $::env(DESIGN_NICKNAME) to count the port delays from"
  }

  # Each flop's distance from the middle rank, the larger of that by its
  # late arrival at the slow corner and that by its early one at the fast
  # corner, the arrivals that setup and hold paths take
  set distance [dict create]
  foreach property {arrival_max_rise arrival_min_rise} {
    set ranked [lsort -real -index 1 [lmap pin $flops { list $pin [get_property [get_pins $pin] $property] }]]
    set rank 0
    foreach entry $ranked {
      set pin [lindex $entry 0]
      set away [expr {abs($rank - ($count - 1) / 2.0)}]
      if {![dict exists $distance $pin] || [dict get $distance $pin] < $away} {
        dict set distance $pin $away
      }
      incr rank
    }
  }
  set pairs [lmap {pin away} [dict get $distance] { list $pin $away }]
  set reference [lindex [lsort -real -index 1 [lsort -index 0 $pairs]] 0 0]
  set late [get_property [get_pins $reference] arrival_max_rise]
  set early [get_property [get_pins $reference] arrival_min_rise]
  puts [format "Reference register %s of %d flops at the ports, %.3f ns late at the slow corner, %.3f ns early at the fast one, %.0f ranks from the middle" \
          $reference $count $late $early [dict get $distance $reference]]
  if {$reference eq $current} {
    return 0
  }

  set delay_line {^set_(input|output)_delay (-?[0-9.]+) -clock \[get_clocks \{([^\}]+)\}\]((?: -rise| -fall)?) -(min|max) -add_delay(?: -reference_pin \[get_pins \{[^\}]+\}\])? \[get_ports \{([^\}]+)\}\]$}
  set stream [open $sdc_file r]
  set delays {}
  foreach line [split [read $stream] "\n"] {
    if {[regexp $delay_line $line -> direction value clock edge min_max port]} {
      lappend delays [list $direction $value $clock $edge $min_max $port]
    } elseif {[string match set_*_delay* $line]} {
      error "port delay not understood: $line"
    }
  }
  close $stream
  set cleared [dict create]
  foreach delay $delays {
    lassign $delay direction value clock edge min_max port
    if {![dict exists $cleared $port]} {
      unset_${direction}_delay -clock [get_clocks $clock] [get_ports $port]
      dict set cleared $port 1
    }
  }
  foreach delay $delays {
    lassign $delay direction value clock edge min_max port
    set_${direction}_delay $value -clock [get_clocks $clock] {*}$edge -$min_max -add_delay \
      -reference_pin [get_pins $reference] [get_ports $port]
  }
  return 1
}
