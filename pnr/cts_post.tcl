# Port delays moved to the unit's reference register, then the repair after the clock tree

source [file join [file dirname [info script]] reference.tcl]

# Median register at the ports
# The constraints name a provisional register, because every register sees
# the ideal clock before the tree is built. We move every port delay to the
# flop at the ports whose arrival is the median, so that the block's tree
# balances the units at the middle of each unit's tree rather than at one
# end of it.
move_to_median_register

# Repair as the flow's clock tree step does it, now on the unit's reference
repair_timing_helper
detailed_placement
check_placement -verbose
