# Execution pipes against host arithmetic
EXEC_UNIT_DIR := dv/unit/exec
EXEC_BUILD := $(BUILD)/unit/exec
EXEC_SOURCES := $(RTL)/pkg/gsc_pkg.sv $(RTL)/common/gsc_carry_save_array.sv \
  $(RTL)/common/gsc_carry_select_adder.sv $(RTL)/common/gsc_leading_zeros.sv \
  $(wildcard $(RTL)/exec/*.sv) $(EXEC_UNIT_DIR)/tb_exec.sv
EXEC_MODEL := $(EXEC_UNIT_DIR)/exec_model.cpp

UNIT_TESTS += unit-exec

.PHONY: unit-exec unit-exec-long

$(EXEC_BUILD)/Vtb_exec: $(EXEC_SOURCES) $(EXEC_MODEL)
	@mkdir -p $(EXEC_BUILD)
	$(VERILATOR) --binary --timing --assert -O2 -j 2 \
	  --top-module tb_exec -Mdir $(EXEC_BUILD) -o Vtb_exec \
	  -CFLAGS "-O1 -std=c++17" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  $(EXEC_SOURCES) $(abspath $(EXEC_MODEL))

unit-exec: $(EXEC_BUILD)/Vtb_exec
	python3 $(RTL)/exec/gsc_sfu_table_gen.py | cmp - $(RTL)/exec/gsc_sfu_table.sv
	$(EXEC_BUILD)/Vtb_exec +vectors=100000 +seed=1 +verilator+quiet

# At least a million FMA-pipe and SFU lane results, outside the regular suite
unit-exec-long: $(EXEC_BUILD)/Vtb_exec
	$(EXEC_BUILD)/Vtb_exec +vectors=1200000 +sfu_vectors=4000000 +seed=11 +verilator+quiet
