# Reset paths back in before the constraints are written for the later steps
unset_path_exceptions -from [get_ports rst_ni]
