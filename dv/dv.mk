# System-level tests: gsc_core in the Verilated C++ harness

TOP_BUILD ?= $(BUILD)/top
TOP_BIN := $(TOP_BUILD)/gsc_sim
TOP_SEEDS ?= 1
TOP_LONG_SEEDS ?= 2 3 4 5 6
TOP_JOBS ?= 2

DV_DIR := $(abspath dv)
DV_CXX := $(wildcard dv/harness/*.cpp) dv/tests/gsc_tests.cpp dv/tests/gsc_tests_ras.cpp \
  dv/tests/gsc_tests_lsu_check.cpp dv/tests/gsc_tests_sweep.cpp dv/tests/gsc_tests_reuse.cpp dv/tests/gsc_sim.cpp \
  $(wildcard dv/asm/*.cpp) $(filter-out dv/model/gsc_run.cpp,$(wildcard dv/model/*.cpp))
DV_DEPS := $(DV_CXX) $(wildcard dv/harness/*.h dv/tests/*.h dv/model/*.h dv/asm/*.h) dv/tb/gsc_tb_top.sv \
  $(wildcard $(RTL)/*.f $(RTL)/*/*.sv)

# Build speed only, the checks are unchanged. The root module comes out as a
# few huge functions, so we split them for the compiler and keep -O0 on the
# code that runs once at startup.
TOP_SPEED_FLAGS ?= --unroll-count 4 --output-split 5000 --output-split-cfuncs 5000 \
  -MAKEFLAGS "OPT_SLOW=-O0 OPT_GLOBAL=-O1"

TOP_VFLAGS := --cc --exe --build -j $(JOBS) $(TOP_SPEED_FLAGS) --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique +define+GSC_FAULT_INJECT +define+GSC_GANG_TABLE_HOOK --top-module gsc_tb_top \
  -CFLAGS "-std=c++17 -I$(DV_DIR) -I$(DV_DIR)/harness -I$(DV_DIR)/tests" \
  -CFLAGS '-DGSC_CASES_DIR=\"$(DV_DIR)/tests/cases\"'
TOP_VFLAGS += dv/tb/gsc_coll_probe.sv dv/tb/gsc_sched_probe.sv dv/tb/gsc_ord_probe.sv

.PHONY: build-top build-top-reduced test-top test-top-long test-harness

build-top: $(TOP_BIN)

$(TOP_BIN): $(DV_DEPS)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(TOP_VFLAGS) -Mdir $(TOP_BUILD)/obj -o $(abspath $(TOP_BIN)) \
	  -f $(RTL)/gsc_core.f dv/tb/gsc_tb_top.sv $(abspath $(DV_CXX)) > $(TOP_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(TOP_BUILD)/build.log; exit 1; }

# The two-slice build, for gsc_sim --reduced
TOP_REDUCED_BIN := $(TOP_BUILD)-reduced/gsc_sim

build-top-reduced: $(TOP_REDUCED_BIN)

$(TOP_REDUCED_BIN): $(DV_DEPS)
	@mkdir -p $(TOP_BUILD)-reduced
	$(VERILATOR) $(TOP_VFLAGS) +define+GSC_REDUCED -Mdir $(TOP_BUILD)-reduced/obj \
	  -o $(abspath $(TOP_REDUCED_BIN)) -f $(RTL)/gsc_core.f dv/tb/gsc_tb_top.sv $(abspath $(DV_CXX)) \
	  > $(TOP_BUILD)-reduced/build.log 2>&1 || { tail -n 40 $(TOP_BUILD)-reduced/build.log; exit 1; }

# With TOP_TEST_COVERAGE=1 the CI list runs on the coverage build of the
# full-size simulator and leaves its counts for make coverage, which then does
# not run the list again. The checks are the same in both builds.
TOP_TEST_COVERAGE ?=
TOP_TEST_BIN = $(if $(TOP_TEST_COVERAGE),$(COV_BUILD)/top/gsc_sim,$(TOP_BIN))

# The CI list and the two-slice list run as one batch, so one summary closes both
test-top: $(if $(TOP_TEST_COVERAGE),coverage-build,$(TOP_BIN)) $(TOP_REDUCED_BIN) test-harness
	@mkdir -p $(TOP_BUILD)
	@cat dv/tests/ci_tests.txt dv/tests/reduced_tests.txt > $(TOP_BUILD)/test_list.txt
ifneq ($(TOP_TEST_COVERAGE),)
	@rm -rf $(COV_BUILD)/data/top $(COV_BUILD)/top-test.passed
	@mkdir -p $(COV_BUILD)/data/top
	@GSC_COV_DIR=$(COV_DIR)/data/top sh dv/tests/run_tests.sh $(TOP_TEST_BIN) $(TOP_BUILD)/test_list.txt \
	  dv/tests/known_failing.txt $(TOP_BUILD)/results $(TOP_JOBS) "$(TOP_SEEDS)" $(TOP_REDUCED_BIN)
	@touch $(COV_BUILD)/top-test.passed
else
	@sh dv/tests/run_tests.sh $(TOP_BIN) $(TOP_BUILD)/test_list.txt dv/tests/known_failing.txt \
	  $(TOP_BUILD)/results $(TOP_JOBS) "$(TOP_SEEDS)" $(TOP_REDUCED_BIN)
endif

test-top-long: $(TOP_BIN) $(TOP_REDUCED_BIN)
	@sh dv/tests/run_tests.sh $(TOP_BIN) dv/tests/long_tests.txt dv/tests/known_failing.txt \
	  $(TOP_BUILD)/results-long $(TOP_JOBS) "$(TOP_SEEDS) $(TOP_LONG_SEEDS)" $(TOP_REDUCED_BIN)

# Harness pieces against their own small checks, without the core
HARNESS_CHECK := $(TOP_BUILD)/gsc_harness_check
$(HARNESS_CHECK): dv/tests/gsc_harness_check.cpp dv/harness/gsc_axi_l2.cpp dv/harness/gsc_apb.cpp \
  dv/harness/gsc_distributor.cpp dv/harness/gsc_ports.cpp $(wildcard dv/harness/*.h)
	@mkdir -p $(TOP_BUILD)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Idv/harness -o $@ $(filter %.cpp,$^)

test-harness: $(HARNESS_CHECK)
	$(HARNESS_CHECK)
