# Time the reset pins now that placement has buffered the reset net
unset_path_exceptions -from [get_ports rst_ni]
