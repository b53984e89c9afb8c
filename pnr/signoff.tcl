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

puts $signoff_file "end"
close $signoff_file
