# Sign-off figures of a routed unit, one per line, for the layout report

set signoff_file [open $::env(REPORTS_DIR)/signoff.txt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Timing at each corner on the extracted parasitics
foreach corner $::env(CORNERS) {
  puts $signoff_file [format "setup_slack %s %.3f" $corner [worst_slack -max -corner $corner]]
  puts $signoff_file [format "hold_slack %s %.3f" $corner [worst_slack -min -corner $corner]]
  puts $signoff_file [format "setup_tns %s %.3f" $corner [total_negative_slack -max -corner $corner]]
  puts $signoff_file [format "hold_tns %s %.3f" $corner [total_negative_slack -min -corner $corner]]
}

# Cells, macros and area, fill and tap cells left out
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [is_physical_only_master $master] } {
    continue
  }
  if { [$master getType] == "BLOCK" } {
    incr macros
  } else {
    incr cells
  }
  set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}
set die [$block getDieArea]
set die_area [expr { double([$die dx]) * [$die dy] / ($dbu * $dbu) }]
puts $signoff_file "cells $cells"
puts $signoff_file "macros $macros"
puts $signoff_file [format "cell_area %.1f" $cell_area]
puts $signoff_file [format "die_area %.1f" $die_area]

# Signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $signoff_file "signal_nets $signal_nets"
puts $signoff_file "unrouted_nets $unrouted"

# Opens and dead ends by metal alone, from the router's own check, which
# the make include names. Without it the report fails the unit.
if {[info exists ::env(PNR_WIRING_TCL)] && $::env(PNR_WIRING_TCL) ne ""} {
  source $::env(PNR_WIRING_TCL)
  puts $signoff_file "open_wiring [open_wiring_count]"
} else {
  puts $signoff_file "open_wiring unchecked"
}

# Design rules of the final layout, as the router checks them
set drc_file $::env(REPORTS_DIR)/signoff_drc.rpt
drt::check_drc -output_file $drc_file
# Only the check's own category counts, because global routing leaves its
# congestion markers in the block too.
set markers 0
foreach category [$block getMarkerCategories] {
  if { [$category getName] == "DRC" } {
    incr markers [$category getMarkerCount]
  }
}
puts $signoff_file "drc_violations $markers"

# Maximum slew, capacitance and fanout at each corner
# Each check keeps its own list of violating pins beside the figures.
foreach corner $::env(CORNERS) {
  foreach check {max_slew max_capacitance max_fanout} {
    set check_file $::env(REPORTS_DIR)/signoff_${check}_${corner}.rpt
    report_check_types -$check -violators -corner $corner -max_count 1000000 > $check_file
    set violations 0
    set stream [open $check_file r]
    foreach line [split [read $stream] "\n"] {
      if { [string match "*(VIOLATED)" [string trim $line]] } {
        incr violations
      }
    }
    close $stream
    puts $signoff_file "${check}_violations $corner $violations"
  }
}

# The same checks counted by the timer over every corner, so that a report
# whose lines no longer end as the count above expects still fails
puts $signoff_file [format "limit_violations %d %d %d" [sta::max_slew_violation_count] \
  [sta::max_capacitance_violation_count] [sta::max_fanout_violation_count]]

# Clock insertion delay over every register and macro clock pin, at each corner
# The latency report gives the earliest and the latest arrival of the rising
# edge at such a pin. A unit without registers has no such line.
set registers [llength [all_registers -clock_pins]]
puts $signoff_file "registers $registers"
foreach corner $::env(CORNERS) {
  set latency_file $::env(REPORTS_DIR)/signoff_latency_${corner}.rpt
  report_clock_latency -corner $corner -digits 4 > $latency_file
  set stream [open $latency_file r]
  set found 0
  set edge ""
  foreach line [split [read $stream] "\n"] {
    if { [regexp {^(rise|fall) -> } $line -> edge] } {
      continue
    }
    if { $edge == "rise" && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $line -> early late] } {
      puts $signoff_file "clock_latency $corner $early $late"
      set found 1
      break
    }
  }
  close $stream
  if { !$found && $registers > 0 } {
    puts $signoff_file "clock_latency $corner missing"
  }
}

# Constraints as applied, for the port and cut budgets
write_sdc -no_timestamp $::env(REPORTS_DIR)/signoff.sdc

# Reference register of the port delays, and the flops at the ports
# The reference's arrival is given early and late at each corner. The flops
# at the ports are ranked by their late arrival at the slow corner and their
# early one at the fast corner, the arrivals that setup and hold paths take.
source [file join [file dirname [info script]] reference.tcl]
set reference [reference_pin $::env(REPORTS_DIR)/signoff.sdc]
if {$reference eq ""} {
  puts $signoff_file "reference none"
} else {
  puts $signoff_file "reference $reference"
  foreach corner $::env(CORNERS) {
    set arrival [clock_arrival $reference $corner]
    if {[llength $arrival] == 2} {
      puts $signoff_file [format "reference_arrival %s %.4f %.4f" $corner {*}$arrival]
    } else {
      puts $signoff_file "reference_arrival $corner missing"
    }
  }
  set flops [port_register_clocks]
  foreach {corner property} {slow arrival_max_rise fast arrival_min_rise} {
    set arrivals [lsort -real [lmap pin $flops { get_property [get_pins $pin] $property }]]
    set count [llength $arrivals]
    if {$count == 0} {
      puts $signoff_file "port_flops $corner missing"
      continue
    }
    set quartiles [lmap share {0 0.25 0.5 0.75 1} { lindex $arrivals [expr {int(round($share * ($count - 1)))}] }]
    puts $signoff_file [format "port_flops %s %d %.4f %.4f %.4f %.4f %.4f" $corner $count {*}$quartiles]
  }
}

puts $signoff_file "end"
close $signoff_file
