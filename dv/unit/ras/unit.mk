# gsc_ras register, record, counter and local-reset tests
UNIT_TESTS += unit-ras

RAS_BUILD := $(BUILD)/unit/ras
RAS_SOURCES := $(RTL)/pkg/gsc_pkg.sv $(RTL)/ras/gsc_ras_log.sv $(RTL)/ras/gsc_ras.sv \
  dv/unit/ras/tb_ras.sv

# The summary is printed again as the last line, after the simulator's own
.PHONY: unit-ras
$(RAS_BUILD)/Vtb_ras: $(RAS_SOURCES)
	mkdir -p $(RAS_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_ras \
	  -CFLAGS -O0 -j 2 --Mdir $(RAS_BUILD) $(RAS_SOURCES) > $(RAS_BUILD)/build.log 2>&1 \
	  || (tail -n 20 $(RAS_BUILD)/build.log; exit 1)

unit-ras: $(RAS_BUILD)/Vtb_ras
	status=0; \
	$(RAS_BUILD)/Vtb_ras +verilator+seed+3 +verilator+rand+reset+2 +verilator+quiet > $(RAS_BUILD)/run.log 2>&1 || status=1; \
	cat $(RAS_BUILD)/run.log; \
	awk '/^[0-9]+ passed, [0-9]+ failed$$/ { p = $$1; f = $$3; n++ } \
	  END { if (n != 1) f++; printf "%d passed, %d failed\n", p, f; exit (f != 0) }' \
	  $(RAS_BUILD)/run.log || status=1; \
	exit $$status
