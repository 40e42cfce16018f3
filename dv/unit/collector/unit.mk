# Collectors, bank arbiter and register file under random traffic
UNIT_TESTS += unit-collector

COLLECTOR_BUILD := $(BUILD)/unit/collector
COLLECTOR_SOURCES := \
	$(RTL)/pkg/gsc_pkg.sv \
	$(RTL)/pkg/gsc_secded_pkg.sv \
	$(RTL)/regfile/gsc_rf_pkg.sv \
	$(RTL)/common/gsc_ram_sp.sv \
	$(RTL)/common/gsc_secded_enc.sv \
	$(RTL)/common/gsc_secded_dec.sv \
	$(RTL)/common/gsc_fifo.sv \
	$(RTL)/common/gsc_rr_arb.sv \
	$(RTL)/regfile/gsc_rf_wqueue.sv \
	$(RTL)/regfile/gsc_rf_bank.sv \
	$(RTL)/regfile/gsc_regfile.sv \
	$(RTL)/collector/gsc_coll_arb.sv \
	$(RTL)/collector/gsc_coll_err.sv \
	$(RTL)/collector/gsc_coll_read.sv \
	$(RTL)/collector/gsc_collector.sv \
	dv/common/gsc_tb_secded_pkg.sv \
	dv/unit/collector/tb_collector.sv

# Loop unrolling is capped because the checking loops of the testbench would
# otherwise unroll into hundreds of megabytes of C++.
.PHONY: unit-collector
$(COLLECTOR_BUILD)/tb_collector: $(COLLECTOR_SOURCES)
	mkdir -p $(COLLECTOR_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique --unroll-count 4 \
		--top-module tb_collector -Mdir $(COLLECTOR_BUILD) -o tb_collector $(COLLECTOR_SOURCES)

unit-collector: $(COLLECTOR_BUILD)/tb_collector
	$(COLLECTOR_BUILD)/tb_collector +verilator+rand+reset+2 +verilator+seed+7 +verilator+quiet \
		+known_failing=dv/known_failing.txt > $(COLLECTOR_BUILD)/run.log; status=$$?; \
		cat $(COLLECTOR_BUILD)/run.log; \
		test $$status -eq 0 && grep -q "^[0-9]* passed, 0 failed, [0-9]* known failures$$" $(COLLECTOR_BUILD)/run.log
