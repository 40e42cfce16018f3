# Time the reset pins now that placement has buffered the reset net
unset_path_exceptions -from [get_ports rst_ni]

# The clock tree is built next, and from here on each corner has its own mode
source [file join [file dirname [info script]] corner_modes.tcl]
