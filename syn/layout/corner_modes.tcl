# A timing mode for each corner, so that the port clock follows each corner's own tree

# The port clock takes its latency from the registers of every scene in its
# mode. With both corners in the flow's one mode it ran from the fast tree's
# earliest arrival to the slow tree's latest, and nearly every port then
# missed hold at one corner or the other.
set corner_sdc $::env(OBJECTS_DIR)/corner_modes.sdc
write_sdc $corner_sdc

# The flow's own scenes cannot be dropped, so they are left in a mode with
# no constraints, where they time nothing. The first new mode takes over the
# default one and empties it.
set_mode flow_corners
foreach corner $::env(CORNERS) {
  read_sdc -mode $corner $corner_sdc
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}

# Wire values for the new scenes
if {[env_var_exists_and_non_empty LAYER_PARASITICS_FILE]} {
  source $::env(LAYER_PARASITICS_FILE)
} else {
  source $::env(PLATFORM_DIR)/setRC.tcl
}

# The step writes the constraints of the mode of commands
set_mode [lindex $::env(CORNERS) 0]
