# Port delays moved to the unit's reference register, then the repair after the clock tree

source [file join [file dirname [info script]] reference.tcl]

# Median register at the ports
# The constraints name a provisional register, because every register sees
# the ideal clock before the tree is built. We move every port delay to the
# flop whose late arrival at the slow corner is the median of the flops at
# the unit's ports, so that the block's tree balances the units at the
# middle of each unit's tree rather than at one end of it.
set sdc_file [file join $::env(OBJECTS_DIR) cts_ports.sdc]
write_sdc -no_timestamp $sdc_file
set provisional [reference_pin $sdc_file]
if {$provisional ne ""} {
  set ranked {}
  foreach pin [port_register_clocks] {
    lappend ranked [list $pin [get_property [get_pins $pin] arrival_max_rise]]
  }
  if {[llength $ranked] == 0} {
    error "no flop at the ports of $::env(DESIGN_NICKNAME) to count the port delays from"
  }
  set ranked [lsort -real -index 1 $ranked]
  lassign [lindex $ranked [expr {([llength $ranked] - 1) / 2}]] reference arrival
  puts [format "Reference register %s, %.3f ns late, the median of %d flops at the ports (%.3f to %.3f ns)" \
          $reference $arrival [llength $ranked] [lindex $ranked 0 1] [lindex $ranked end 1]]

  # Every delay of a port goes and comes back with the new pin, because
  # removing one removes all of that port's delays on the clock.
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
}

# Repair as the flow's clock tree step does it, now on the unit's reference
repair_timing_helper
detailed_placement
check_placement -verbose
