UNIT_TESTS += unit-diverge

DIVERGE_BUILD := $(BUILD)/unit/diverge
DIVERGE_SRCS := $(RTL)/pkg/gsc_pkg.sv $(RTL)/pkg/gsc_secded_pkg.sv $(RTL)/diverge/gsc_diverge_pkg.sv \
  $(RTL)/common/gsc_rr_arb.sv $(RTL)/common/gsc_ram_1r1w.sv $(RTL)/common/gsc_secded_enc.sv \
  $(RTL)/common/gsc_secded_dec.sv $(RTL)/diverge/gsc_diverge_warp.sv $(RTL)/diverge/gsc_diverge_select.sv \
  $(RTL)/diverge/gsc_diverge_table.sv $(RTL)/diverge/gsc_diverge_resolve.sv \
  $(RTL)/diverge/gsc_diverge.sv dv/unit/diverge/tb_diverge.sv

.PHONY: unit-diverge
# The C++ file goes in by its absolute path, so that a build folder copied to
# another depth, as each mutant's is, still finds it
DIVERGE_DPI := dv/unit/diverge/tb_diverge_dpi.cpp

$(DIVERGE_BUILD)/obj/Vtb_diverge: $(DIVERGE_SRCS) $(DIVERGE_DPI)
	@mkdir -p $(DIVERGE_BUILD)
	$(VERILATOR) --binary --timing --assert --unroll-count 4 --build-jobs 2 +define+GSC_FAULT_INJECT -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_diverge -Mdir $(DIVERGE_BUILD)/obj $(DIVERGE_SRCS) $(abspath $(DIVERGE_DPI)) > $(DIVERGE_BUILD)/build.log 2>&1 \
	  || { tail -40 $(DIVERGE_BUILD)/build.log; exit 1; }

# Slot reuse runs decode's advance queue and the gang manager in front of the unit
DIVERGE_REUSE_SRCS := $(filter-out dv/unit/diverge/tb_diverge.sv,$(DIVERGE_SRCS)) \
  $(RTL)/decode/gsc_decode_adv.sv $(RTL)/gang/gsc_gang_arb.sv $(RTL)/gang/gsc_gang.sv \
  dv/unit/diverge/tb_diverge_reuse.sv

$(DIVERGE_BUILD)/reuse/Vtb_diverge_reuse: $(DIVERGE_REUSE_SRCS)
	@mkdir -p $(DIVERGE_BUILD)/reuse
	$(VERILATOR) --binary --timing --assert --unroll-count 4 --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_diverge_reuse -Mdir $(DIVERGE_BUILD)/reuse $(DIVERGE_REUSE_SRCS) \
	  > $(DIVERGE_BUILD)/reuse.log 2>&1 || { tail -40 $(DIVERGE_BUILD)/reuse.log; exit 1; }

unit-diverge: $(DIVERGE_BUILD)/obj/Vtb_diverge $(DIVERGE_BUILD)/reuse/Vtb_diverge_reuse
	$(DIVERGE_BUILD)/obj/Vtb_diverge +verilator+quiet | grep -v '^- ' | tee $(DIVERGE_BUILD)/run.log
	$(DIVERGE_BUILD)/reuse/Vtb_diverge_reuse +verilator+quiet | grep -v '^- ' | tee $(DIVERGE_BUILD)/reuse_run.log
	@tail -1 $(DIVERGE_BUILD)/run.log | grep -q '^[0-9]* passed, 0 failed$$'
	@tail -1 $(DIVERGE_BUILD)/reuse_run.log | grep -q '^[0-9]* passed, 0 failed$$'
