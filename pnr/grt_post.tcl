# Reference register taken again on the global routes, with the repair that a move needs

source [file join [file dirname [info script]] reference.tcl]

# The clock tree's wires were only estimated from placement when the
# reference was first taken, and their global routes can reorder the flops
# at the ports by a few tens of picoseconds. A moved reference shifts every
# port's budget by that much, so the repair runs again on the routes.
if {[move_to_median_register]} {
  global_route -start_incremental
  repair_timing_helper
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
}
