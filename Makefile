# Greta-SC: lint, test and elaboration entry points (see README.rst)

VERILATOR ?= verilator
SLANG ?= slang
BUILD ?= build
RTL ?= rtl
JOBS ?= $(shell nproc)

CORE_F := $(RTL)/gsc_core.f
REDUCED_TOP := $(RTL)/core/gsc_core_reduced.sv

UNIT_TESTS :=
include $(wildcard dv/unit/*/unit.mk)
-include dv/dv.mk
include dv/coverage.mk
include dv/mutants/mutants.mk
include formal/formal.mk
include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang test test-unit model formal clean

all: lint elab test

# Lint of both shipped builds; waivers sit in the sources with their reasons
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(CORE_F) --top-module gsc_core
	$(VERILATOR) --lint-only -Wall -f $(CORE_F) $(REDUCED_TOP) --top-module gsc_core_reduced

lint-slang:
	$(SLANG) -q -f $(CORE_F) --top gsc_core
	$(SLANG) -q -f $(CORE_F) $(REDUCED_TOP) --top gsc_core_reduced

# Unit tests run side by side; a test named in dv/known_failing.txt is
# reported but does not fail the target, and neither does a case of a
# testbench named there, whose summary line is shown under its test. With
# UNIT_TEST_COVERAGE=1 the units of COV_UNITS run on their coverage builds
# (see dv/coverage.mk).
test: test-unit test-top

test-unit:
	@mkdir -p $(BUILD)/results $(if $(UNIT_COVERAGE_TESTS),$(COV_BUILD)/unit)
	@printf '%s\n' $(UNIT_TESTS) | xargs -P $(JOBS) -I{} sh -c \
	  'case " $(UNIT_COVERAGE_TESTS) " in \
	     *" {} "*) $(call cov_unit_run,{}) && touch $(COV_DIR)/unit/{}.passed ;; \
	     *) $(MAKE) --no-print-directory {} ;; \
	   esac > $(BUILD)/results/{}.log 2>&1; echo $$? > $(BUILD)/results/{}.rc'
	@pass=0; fail=0; known=0; \
	for t in $(UNIT_TESTS); do \
	  if [ "$$(cat $(BUILD)/results/$$t.rc)" = 0 ]; then pass=$$((pass+1)); echo "PASS $$t"; \
	    grep '^KNOWN FAIL [a-z_0-9]*:' $(BUILD)/results/$$t.log | sed 's/^/  /'; \
	  elif grep -qx "$$t" dv/known_failing.txt; then known=$$((known+1)); echo "KNOWN FAIL $$t"; \
	  else fail=$$((fail+1)); echo "FAIL $$t"; tail -n 25 $(BUILD)/results/$$t.log; fi; \
	done; \
	echo "unit: $$pass passed, $$fail failed, $$known known failures"; \
	test $$fail -eq 0

# Formal proofs, then their properties in a random simulation run
formal: formal-proofs formal-sim

# Protocol models, outside CI
model:
	$(MAKE) -C dv/murphi BUILD=$(abspath $(BUILD))/murphi

clean:
	rm -rf $(BUILD)
