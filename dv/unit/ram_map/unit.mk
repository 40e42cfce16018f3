UNIT_TESTS += unit-ram-map

RAM_MAP_SOURCES := syn/asap7/gsc_asap7_pkg.sv syn/asap7/gsc_asap7_sp_column.sv \
  syn/asap7/gsc_asap7_rf_column.sv syn/asap7/gsc_ram_sp.sv syn/asap7/gsc_ram_1r1w.sv \
  $(wildcard syn/asap7/models/*.sv) \
  dv/unit/ram_map/tb_ram_sp_check.sv dv/unit/ram_map/tb_ram_1r1w_check.sv dv/unit/ram_map/tb_ram_map.sv

.PHONY: unit-ram-map
unit-ram-map:
	mkdir -p $(BUILD)/unit/ram_map
	$(VERILATOR) --binary --timing --assert -j 2 -MAKEFLAGS OPT_FAST=-O1 --top-module tb_ram_map \
	  -Mdir $(BUILD)/unit/ram_map -o tb_ram_map $(RAM_MAP_SOURCES)
	$(BUILD)/unit/ram_map/tb_ram_map
