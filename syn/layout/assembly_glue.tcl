# Buffering of the glue logic between the units, on a rough placement of its
# own with pin-only views of the units

set dir $::env(ASSEMBLY_DIR)

read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
read_lef $dir/units.lef
foreach library $::env(WC_LIB_FILES) {
  read_liberty $library
}
read_verilog $dir/glue.v
link_design $::env(ASSEMBLY_TOP)
read_sdc $::env(ASSEMBLY_SDC)

# Synthesis leaves nets of a thousand loads, such as the core reset, on one
# small cell. Repair needs placed cells to buffer them, so the glue gets a
# floorplan of its own at low utilization, wide enough for the core's pins.
initialize_floorplan -utilization 10 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
make_tracks
source $::env(PLATFORM_DIR)/setRC.tcl
place_pins -hor_layers {M4 M6} -ver_layers {M5 M7} -min_distance 1 -min_distance_in_tracks
global_placement -density 0.5
estimate_parasitics -placement

repair_design
report_check_types -max_slew -max_capacitance -max_fanout -violators > $dir/glue_limits.rpt
write_verilog $dir/glue_buffered.v
