# gsc_cta placement, barrier and report tests, full and reduced builds
UNIT_TESTS += unit-cta

CTA_BUILD := $(BUILD)/unit/cta
CTA_SOURCES := $(RTL)/pkg/gsc_pkg.sv $(RTL)/cta/gsc_cta_pkg.sv $(RTL)/cta/gsc_cta_search.sv $(RTL)/cta/gsc_cta_place.sv \
  $(RTL)/cta/gsc_cta_barrier.sv $(RTL)/cta/gsc_cta.sv dv/unit/cta/tb_cta.sv
CTA_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_cta \
  -CFLAGS -O0 -j 2

# Both builds compile side by side, and the last line sums both runs
.PHONY: unit-cta
unit-cta:
	mkdir -p $(CTA_BUILD)/full $(CTA_BUILD)/reduced
	$(VERILATOR) $(CTA_VFLAGS) -GReduced=0 --Mdir $(CTA_BUILD)/full $(CTA_SOURCES) \
	  > $(CTA_BUILD)/full.build.log 2>&1 & full=$$!; \
	$(VERILATOR) $(CTA_VFLAGS) -GReduced=1 --Mdir $(CTA_BUILD)/reduced $(CTA_SOURCES) \
	  > $(CTA_BUILD)/reduced.build.log 2>&1; reduced=$$?; \
	wait $$full; full=$$?; \
	if [ $$full -ne 0 ] || [ $$reduced -ne 0 ]; then \
	  tail -n 20 $(CTA_BUILD)/full.build.log $(CTA_BUILD)/reduced.build.log; exit 1; fi
	status=0; \
	$(CTA_BUILD)/full/Vtb_cta +verilator+seed+1 +verilator+rand+reset+2 +verilator+quiet | tee $(CTA_BUILD)/full.log \
	  || status=1; \
	$(CTA_BUILD)/reduced/Vtb_cta +verilator+seed+2 +verilator+rand+reset+2 +verilator+quiet | tee $(CTA_BUILD)/reduced.log \
	  || status=1; \
	cat $(CTA_BUILD)/full.log $(CTA_BUILD)/reduced.log | awk \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ { p += $$1; f += $$3; n++ } \
	   END { if (n != 2) f++; printf "%d passed, %d failed\n", p, f; exit (f != 0) }' || status=1; \
	exit $$status
