# Reset paths out of the floorplan's timing repair
# The reset input drives every register as one unbuffered net until
# placement buffers it, so its recovery paths would only mislead the repair.
set_false_path -from [get_ports rst_ni]
