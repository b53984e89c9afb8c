# L2 TLB macros in two columns at the core's left and right edges

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr { double([$core xMin]) / $dbu }]
set core_bottom [expr { double([$core yMin]) / $dbu }]
set core_right [expr { double([$core xMax]) / $dbu }]
set core_top [expr { double([$core yMax]) / $dbu }]

set macro_names {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] == "BLOCK" } {
    lappend macro_names [$inst getName]
  }
}
set macro_names [lsort -dictionary $macro_names]
set macro_count [llength $macro_names]
if { $macro_count == 0 } {
  error "l2tlb_macros: the netlist has no macro"
}

set first_master [[$block findInst [lindex $macro_names 0]] getMaster]
set macro_width [expr { double([$first_master getWidth]) / $dbu }]
set macro_height [expr { double([$first_master getHeight]) / $dbu }]

# Every pin of the macro is on its bottom edge, so each row keeps a channel
# below it, the bottom row's included, and the top row only the edge gap
# above it. Rows are spread evenly over what the core's height leaves.
set edge_gap 10.0
set rows [expr { ($macro_count + 1) / 2 }]
set channel [expr { ($core_top - $core_bottom - $edge_gap) / $rows - $macro_height }]
if { $channel < 40.0 } {
  error "l2tlb_macros: $rows rows leave channels under 40 um in the core"
}
set row_pitch [expr { $channel + $macro_height }]

set index 0
foreach name $macro_names {
  set column [expr { $index / $rows }]
  set row [expr { $index % $rows }]
  if { $column == 0 } {
    set x [expr { $core_left + $edge_gap }]
  } else {
    set x [expr { $core_right - $edge_gap - $macro_width }]
  }
  set y [expr { $core_bottom + $channel + $row * $row_pitch }]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}

# Placement blockages in the outer part of each channel
# In the first layout of the SRAM side the placer spread logic over the
# whole channel between two macros, and global routing could not bring its
# nets out past the macros' inner edge (1,643 nets over 1,245 tracks). We
# keep cells out of the outer 60% of every channel, so that what is placed
# there sits at the channel's mouth.
# A strip of about three cell rows right below each macro stays open. Its
# read-data pins in the outer part of the channel otherwise had no site for
# their first buffer near them: the repair's buffer for one of them went to
# another channel, 1.3 mm of route away, and the pin drove 0.18 pF against
# its 0.06 pF limit.
set blocked_width [expr { 0.6 * $macro_width + $edge_gap }]
set halo 2.0
set pin_strip 12.0
for {set column 0} {$column < 2} {incr column} {
  for {set row 0} {$row < $rows} {incr row} {
    set bottom [expr { $core_bottom + $row * $row_pitch + $halo }]
    set top [expr { $core_bottom + $channel + $row * $row_pitch - $halo - $pin_strip }]
    if { $column == 0 } {
      set left $core_left
      set right [expr { $core_left + $blocked_width }]
    } else {
      set left [expr { $core_right - $blocked_width }]
      set right $core_right
    }
    odb::dbBlockage_create $block [expr { round($left * $dbu) }] [expr { round($bottom * $dbu) }] \
      [expr { round($right * $dbu) }] [expr { round($top * $dbu) }]
  }
}
