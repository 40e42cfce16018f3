# gsc_cta placement, barrier and report tests, full and reduced builds
UNIT_TESTS += unit-cta

CTA_BUILD := $(BUILD)/unit/cta
CTA_SOURCES := $(RTL)/pkg/gsc_pkg.sv $(RTL)/cta/gsc_cta_pkg.sv $(RTL)/cta/gsc_cta_search.sv $(RTL)/cta/gsc_cta_place.sv \
  $(RTL)/cta/gsc_cta_barrier.sv $(RTL)/cta/gsc_cta.sv dv/unit/cta/tb_cta.sv
CTA_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_cta \
  -CFLAGS -O0 -j 2

# The full and reduced builds, then both runs; the last line sums them
.PHONY: unit-cta
$(CTA_BUILD)/full/Vtb_cta $(CTA_BUILD)/reduced/Vtb_cta: $(CTA_BUILD)/%/Vtb_cta: $(CTA_SOURCES)
	mkdir -p $(CTA_BUILD)/$*
	$(VERILATOR) $(CTA_VFLAGS) -GReduced=$(if $(filter reduced,$*),1,0) --Mdir $(CTA_BUILD)/$* $(CTA_SOURCES) \
	  > $(CTA_BUILD)/$*.build.log 2>&1 || { tail -n 20 $(CTA_BUILD)/$*.build.log; exit 1; }

unit-cta: $(CTA_BUILD)/full/Vtb_cta $(CTA_BUILD)/reduced/Vtb_cta
	status=0; \
	$(CTA_BUILD)/full/Vtb_cta +verilator+seed+1 +verilator+rand+reset+2 +verilator+quiet | tee $(CTA_BUILD)/full.log \
	  || status=1; \
	$(CTA_BUILD)/reduced/Vtb_cta +verilator+seed+2 +verilator+rand+reset+2 +verilator+quiet | tee $(CTA_BUILD)/reduced.log \
	  || status=1; \
	cat $(CTA_BUILD)/full.log $(CTA_BUILD)/reduced.log | awk \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ { p += $$1; f += $$3; n++ } \
	   END { if (n != 2) f++; printf "%d passed, %d failed\n", p, f; exit (f != 0) }' || status=1; \
	exit $$status
