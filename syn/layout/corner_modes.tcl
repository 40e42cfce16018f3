# A timing mode for each corner, so that the port clock follows each corner's own tree

# The port clock takes its latency from the registers of every scene in its
# mode. With both corners in one mode it ran from the fast tree's earliest
# arrival to the slow tree's latest, and many ports then missed hold at
# one corner or the other.
set corners $::env(TIMING_CORNERS)

# Libraries of the other corners, as the step has read the first one's
foreach corner [lrange $corners 1 end] {
  foreach library $::env(${corner}_LIB_FILES) {
    if {$library ni $::env(LIB_FILES)} {
      read_liberty $library
    }
  }
}

# The first new mode takes over the flow's default mode and empties it, and
# the first new scene takes over its default scene
set corner_sdc $::env(OBJECTS_DIR)/corner_modes.sdc
write_sdc $corner_sdc
foreach corner $corners {
  read_sdc -mode $corner $corner_sdc
}
foreach corner $corners {
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}

# Wire values for the new scenes
if {[env_var_exists_and_non_empty LAYER_PARASITICS_FILE]} {
  source $::env(LAYER_PARASITICS_FILE)
} else {
  source $::env(PLATFORM_DIR)/setRC.tcl
}

# The step writes the constraints of the mode of commands
set_mode [lindex $corners 0]

# The flow's own reports go by corner from here on
set ::env(CORNERS) $corners
