# The design's SECDED encoder and decoder against the testbench's code
UNIT_TESTS += unit-secded

SECDED_BUILD := $(BUILD)/unit/secded
SECDED_SOURCES := $(RTL)/pkg/gsc_pkg.sv $(RTL)/pkg/gsc_secded_pkg.sv $(RTL)/common/gsc_secded_enc.sv \
  $(RTL)/common/gsc_secded_dec.sv dv/common/gsc_tb_secded_pkg.sv dv/unit/secded/tb_secded.sv

.PHONY: unit-secded
unit-secded:
	@mkdir -p $(SECDED_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_secded \
	  -CFLAGS -O1 --build-jobs 2 -Mdir $(SECDED_BUILD)/obj $(SECDED_SOURCES) > $(SECDED_BUILD)/build.log 2>&1 \
	  || { tail -n 20 $(SECDED_BUILD)/build.log; exit 1; }
	$(SECDED_BUILD)/obj/Vtb_secded +verilator+seed+5 +verilator+quiet | grep -v '^- ' | tee $(SECDED_BUILD)/run.log
	@tail -1 $(SECDED_BUILD)/run.log | grep -q '^[0-9]* passed, 0 failed$$'
