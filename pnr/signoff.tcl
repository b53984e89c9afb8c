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
puts $signoff_file "open_wiring [check_wiring]"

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

# Constraints as applied, for the cut budgets between parts
write_sdc -no_timestamp $::env(REPORTS_DIR)/signoff.sdc

# Clock offset applied at ports timed against a reference pin
# The time of a port's input external delay in its path report, less the
# delay, is the clock arrival that the constraints took at the reference
# pin, the latest for setup and the earliest for hold. The port's own
# arrival would also hold the delay of its driving cell. A port bit that
# synthesis left without a load has no path, so we try the ports in turn.
proc external_arrival { port corner min_max report_file } {
  report_checks -from [get_ports $port] -corner $corner -path_delay $min_max -format full -digits 4 \
    > $report_file
  set stream [open $report_file r]
  set text [read $stream]
  close $stream
  if { [regexp -line {^\s*-?[0-9.]+\s+(-?[0-9.]+) [v^] input external delay$} $text -> time] } {
    return $time
  }
  return ""
}

set stream [open $::env(REPORTS_DIR)/signoff.sdc r]
set references {}
foreach line [split [read $stream] "\n"] {
  if { [regexp {^set_input_delay (-?[0-9.]+) .*-(max|min) .*-reference_pin \[get_pins \{([^\}]+)\}\] \[get_ports \{([^\} ]+)} $line -> delay min_max pin port] } {
    dict lappend references [list $pin $min_max] [list $port $delay]
  }
}
close $stream
set pins [lsort -unique [lmap key [dict keys $references] { lindex $key 0 }]]
foreach pin $pins {
  foreach corner $::env(CORNERS) {
    foreach min_max {max min} {
      set offset ""
      set report_file $::env(REPORTS_DIR)/signoff_reference_${corner}_${min_max}.rpt
      if { [dict exists $references [list $pin $min_max]] } {
        foreach sample [lrange [dict get $references [list $pin $min_max]] 0 99] {
          lassign $sample port delay
          set time [external_arrival $port $corner $min_max $report_file]
          if { $time != "" } {
            set offset [format "%.4f %s" [expr { $time - $delay }] $port]
            break
          }
        }
      }
      if { $offset == "" } {
        puts $signoff_file "reference_offset $pin $corner $min_max missing"
      } else {
        puts $signoff_file "reference_offset $pin $corner $min_max $offset"
      }
    }
  }
}

puts $signoff_file "end"
close $signoff_file
