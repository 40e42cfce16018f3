# Load-store unit testbench
UNIT_TESTS += unit-lsu

LSU_SOURCES = \
	$(RTL)/pkg/gsc_pkg.sv \
	$(RTL)/pkg/gsc_secded_pkg.sv \
	$(RTL)/lsu/gsc_lsu_pkg.sv \
	$(RTL)/common/gsc_fifo.sv \
	$(RTL)/common/gsc_rr_arb.sv \
	$(RTL)/common/gsc_ram_sp.sv \
	$(RTL)/common/gsc_ram_1r1w.sv \
	$(RTL)/common/gsc_secded_enc.sv \
	$(RTL)/common/gsc_secded_dec.sv \
	$(RTL)/lsu/gsc_lsu_ecc_enc.sv \
	$(RTL)/lsu/gsc_lsu_ecc_dec.sv \
	$(RTL)/lsu/gsc_lsu_input.sv \
	$(RTL)/lsu/gsc_lsu_smem.sv \
	$(RTL)/lsu/gsc_lsu_coalesce.sv \
	$(RTL)/lsu/gsc_lsu_write.sv \
	$(RTL)/lsu/gsc_lsu_l1_array.sv \
	$(RTL)/lsu/gsc_lsu_l1_mshr.sv \
	$(RTL)/lsu/gsc_lsu_l1_fill.sv \
	$(RTL)/lsu/gsc_lsu_l1.sv \
	$(RTL)/lsu/gsc_lsu_axi.sv \
	$(RTL)/lsu/gsc_lsu_return_count.sv \
	$(RTL)/lsu/gsc_lsu_return_read.sv \
	$(RTL)/lsu/gsc_lsu_return_finish.sv \
	$(RTL)/lsu/gsc_lsu_return.sv \
	$(RTL)/lsu/gsc_lsu.sv \
	dv/common/gsc_tb_secded_pkg.sv \
	dv/unit/lsu/tb_gsc_lsu.sv

# The model is built without C++ optimization, which halves the build (about a
# minute on two cores) for a run of about ten seconds.
LSU_VFLAGS = --binary --timing --assert --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: unit-lsu
$(BUILD)/unit/lsu/obj/Vtb_gsc_lsu: $(LSU_SOURCES)
	@mkdir -p $(BUILD)/unit/lsu
	$(VERILATOR) $(LSU_VFLAGS) --top-module tb_gsc_lsu -Mdir $(BUILD)/unit/lsu/obj $(LSU_SOURCES) \
	  > $(BUILD)/unit/lsu/build.log 2>&1 || { tail -40 $(BUILD)/unit/lsu/build.log; exit 1; }

unit-lsu: $(BUILD)/unit/lsu/obj/Vtb_gsc_lsu
	$(BUILD)/unit/lsu/obj/Vtb_gsc_lsu +verilator+seed+1 +verilator+quiet \
	  +known_failing=dv/known_failing.txt | grep -v '^- ' | tee $(BUILD)/unit/lsu/run.log
	@grep -q '^[0-9]* passed, 0 failed, [0-9]* known failures$$' $(BUILD)/unit/lsu/run.log
