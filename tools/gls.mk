# Gate-level runs of the two-slice netlist in Poppy

GLS_DIR := $(BUILD)/gls
GLS_NETLIST ?= $(SYNTH_DIR)/gsc_core_reduced/gsc_core_reduced.v
GLS_TEST ?= case:sys_all_units@rand
GLS_SEED ?= 1
GLS_JOBS ?= 3
ASAP7_CELL_MODELS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
ASAP7_MACRO_MODELS := $(wildcard syn/asap7/models/*.sv)
GLS_PKG := $(RTL)/pkg/gsc_pkg.sv $(RTL)/pkg/gsc_secded_pkg.sv
GLS_MODELS = $(abspath $(GLS_PKG) $(ASAP7_MACRO_MODELS) $(ASAP7_CELL_MODELS) $(GLS_NETLIST))

.PHONY: gls gls-test gls-xreset

gls: gls-xreset gls-test

$(GLS_NETLIST):
	$(MAKE) synth-reduced

# The case test in poppy verilate with the C++ harness. Flops and macros
# start random (the rand variant), since two-state code has no X.
gls-test: $(GLS_NETLIST)
	@mkdir -p $(GLS_DIR)/test
	@test -n "$(ASAP7_CELL_MODELS)" || { echo "gls: no ASAP7 cell models under $(ASAP7_DIR)"; exit 1; }
	cd $(GLS_DIR)/test && $(POPPY) verilate --cc --exe --build -j $(GLS_JOBS) $(TOP_SPEED_FLAGS) \
	  --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
	  --top-module gsc_tb_gate --prefix Vgsc_tb_top \
	  -CFLAGS "-std=c++17 -I$(DV_DIR) -I$(DV_DIR)/harness -I$(DV_DIR)/tests" \
	  -CFLAGS '-DGSC_CASES_DIR=\"$(DV_DIR)/tests/cases\"' -Mdir obj -o $(abspath $(GLS_DIR))/test/gsc_sim \
	  $(GLS_MODELS) $(abspath dv/tb/gsc_tb_gate.sv $(DV_CXX)) > build.log 2>&1 \
	  || { tail -n 40 build.log; exit 1; }
	$(GLS_DIR)/test/gsc_sim --test $(GLS_TEST) --seed $(GLS_SEED) --reduced > $(GLS_DIR)/test/run.log 2>&1 \
	  || { tail -n 20 $(GLS_DIR)/test/run.log; exit 1; }
	@tail -n 1 $(GLS_DIR)/test/run.log | grep '^PASS '

# Reset from X in four states, the cell models without timing. A second run
# leaves rst_ni high and must trip the port checker.
GLS_XRESET = cd $(GLS_DIR)/xreset && $(POPPY) sim -nospecify --threads $(GLS_JOBS) --cache cache \
  --top gsc_tb_xreset --seed $(GLS_SEED) $(GLS_MODELS) $(abspath dv/tb/gsc_port_xcheck.sv dv/tb/gsc_tb_xreset.sv)

gls-xreset: $(GLS_NETLIST)
	@mkdir -p $(GLS_DIR)/xreset
	@test -n "$(ASAP7_CELL_MODELS)" || { echo "gls: no ASAP7 cell models under $(ASAP7_DIR)"; exit 1; }
	$(GLS_XRESET) > run.log 2>&1 || { tail -n 20 run.log; exit 1; }
	@! grep -qi 'error' $(GLS_DIR)/xreset/run.log
	@grep 'cycles checked after reset' $(GLS_DIR)/xreset/run.log
	$(GLS_XRESET) +skip_reset > skip_reset.log 2>&1; test $$? -eq 1
	@grep -q 'gsc_port_xcheck: unknown control output' $(GLS_DIR)/xreset/skip_reset.log
