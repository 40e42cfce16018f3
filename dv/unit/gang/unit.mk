UNIT_TESTS += unit-gang

GANG_BUILD := $(BUILD)/unit/gang
GANG_SRCS := $(RTL)/pkg/gsc_pkg.sv $(RTL)/common/gsc_rr_arb.sv $(RTL)/gang/gsc_gang_arb.sv \
  $(RTL)/gang/gsc_gang.sv dv/unit/gang/tb_gang.sv

.PHONY: unit-gang
$(GANG_BUILD)/obj/Vtb_gang: $(GANG_SRCS)
	@mkdir -p $(GANG_BUILD)
	$(VERILATOR) --binary --timing --assert --unroll-count 4 --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_gang -Mdir $(GANG_BUILD)/obj $(GANG_SRCS) > $(GANG_BUILD)/build.log 2>&1 \
	  || { tail -40 $(GANG_BUILD)/build.log; exit 1; }

unit-gang: $(GANG_BUILD)/obj/Vtb_gang
	$(GANG_BUILD)/obj/Vtb_gang +verilator+quiet | grep -v '^- ' | tee $(GANG_BUILD)/run.log
	@tail -1 $(GANG_BUILD)/run.log | grep -q '^[0-9]* passed, 0 failed$$'
