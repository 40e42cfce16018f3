# laypnr hook after the floorplan: the virtual port clock of gsc_unit.sdc
# takes the latency of the unit's clock tree at every later step, in each
# timing mode from the registers of that mode's own scenes
align_virtual_clocks -follow
