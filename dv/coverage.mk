# Line, branch and cover-point coverage of rtl/ with Verilator

COV_BUILD ?= $(BUILD)/cov
COV_DIR = $(abspath $(COV_BUILD))
COV_UNITS ?= unit-collector unit-cta unit-diverge unit-exec unit-fe unit-gang unit-lsu unit-ras
COV_UNIT_JOBS ?= 1
COV_SOURCES := dv/coverage/gsc_cov_bind.sv dv/coverage/gsc_cov_dump.cpp $(wildcard dv/coverage/lib/*.sv)

# The cover points sit in a bind file and checker modules of their own. The
# checkers are found through -y, so that they are read after the packages of
# any file list they are put in front of.
COV_VERILATOR = $(VERILATOR) --coverage-line --coverage-user -y $(abspath dv/coverage/lib) \
  $(abspath dv/coverage/gsc_cov_bind.sv) $(abspath dv/coverage/gsc_cov_dump.cpp)

# The full-size simulator of make test, rebuilt when a cover point changes
$(COV_BUILD)/top/gsc_sim: $(COV_SOURCES)

.PHONY: coverage coverage-build coverage-top coverage-top-test coverage-unit coverage-report

# With UNIT_TEST_COVERAGE=1 make test-unit runs the testbenches of COV_UNITS
# on their coverage builds and leaves their counts, and make coverage takes
# the counts of every unit that passed there and whose sources have not
# changed since. It builds and runs any other unit itself. The checks of a
# testbench are the same in both builds.
UNIT_TEST_COVERAGE ?=
UNIT_COVERAGE_TESTS = $(if $(UNIT_TEST_COVERAGE),$(COV_UNITS))
COV_UNIT_INPUTS = $(RTL) dv/unit dv/common dv/coverage dv/known_failing.txt $(MAKEFILE_LIST)

# One unit testbench on its coverage build, with its counts in a folder of its own
cov_unit_run = rm -rf $(COV_DIR)/data/$(1) $(COV_DIR)/unit/$(1).passed; mkdir -p $(COV_DIR)/data/$(1); \
  GSC_COV_DIR=$(COV_DIR)/data/$(1) $(MAKE) --no-print-directory $(1) BUILD=$(COV_DIR)/unit VERILATOR="$(COV_VERILATOR)"

# The report runs even after a failed test, and the target fails all the same
coverage: coverage-build
	@$(if $(UNIT_TEST_COVERAGE),,rm -rf $(COV_BUILD)/unit $(addprefix $(COV_BUILD)/data/,$(COV_UNITS)))
	@$(if $(TOP_TEST_COVERAGE),,rm -rf $(COV_BUILD)/data/top)
	@mkdir -p $(COV_BUILD)/data
	@status=0; \
	$(MAKE) --no-print-directory -k coverage-unit $(if $(TOP_TEST_COVERAGE),coverage-top-test,coverage-top) \
	  || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-build:
	@mkdir -p $(COV_BUILD)
	$(MAKE) --no-print-directory build-top TOP_BUILD=$(COV_BUILD)/top VERILATOR="$(COV_VERILATOR)"

# The CI list with the seeds of TOP_SEEDS. The two-slice list is left out
# because it reached no line, branch or cover point that the CI list misses.
coverage-top:
	@mkdir -p $(COV_BUILD)/data/top
	GSC_COV_DIR=$(COV_DIR)/data/top sh dv/tests/run_tests.sh $(COV_BUILD)/top/gsc_sim dv/tests/ci_tests.txt \
	  dv/tests/known_failing.txt $(COV_BUILD)/results $(TOP_JOBS) "$(TOP_SEEDS)" \
	  > $(COV_BUILD)/results.log 2>&1; status=$$?; tail -n 3 $(COV_BUILD)/results.log; \
	  ls $(COV_BUILD)/data/top/*.dat > /dev/null 2>&1 || { echo "FAIL the system tests wrote no coverage data"; exit 1; }; \
	  exit $$status

# The counts of make test's passing run on the current coverage build, or a
# run of the CI list when there are none
coverage-top-test:
	@if [ -n "$$(find $(COV_BUILD)/top-test.passed -newer $(COV_BUILD)/top/gsc_sim 2>/dev/null)" ] && \
	  ls $(COV_BUILD)/data/top/*.dat > /dev/null 2>&1; then \
	  echo "PASS system tests: counts of the CI list from make test"; \
	else $(MAKE) --no-print-directory coverage-top; fi

# Each unit testbench with its own make rule, built again with coverage, or
# the counts that make test left
coverage-unit:
	@mkdir -p $(COV_BUILD)/unit
	@printf '%s\n' $(COV_UNITS) | xargs -P $(COV_UNIT_JOBS) -I{} sh -c \
	  'rm -f $(COV_DIR)/unit/{}.shared; \
	   if $(if $(UNIT_TEST_COVERAGE),[ -e $(COV_DIR)/unit/{}.passed ] && \
	     [ -z "$$(find $(COV_UNIT_INPUTS) -newer $(COV_DIR)/unit/{}.passed | head -n 1)" ],false); then \
	     touch $(COV_DIR)/unit/{}.shared; echo 0 > $(COV_BUILD)/unit/{}.rc; \
	   else $(call cov_unit_run,{}) > $(COV_BUILD)/unit/{}.log 2>&1; echo $$? > $(COV_BUILD)/unit/{}.rc; fi'
	@fail=0; for t in $(COV_UNITS); do \
	  if [ "$$(cat $(COV_BUILD)/unit/$$t.rc 2>/dev/null)" != 0 ]; then \
	    fail=1; echo "FAIL $$t"; tail -n 20 $(COV_BUILD)/unit/$$t.log; \
	  elif ! ls $(COV_BUILD)/data/$$t/*.dat > /dev/null 2>&1; then \
	    fail=1; echo "FAIL $$t wrote no coverage data"; \
	  elif [ -e $(COV_BUILD)/unit/$$t.shared ]; then echo "PASS $$t: counts from make test"; \
	  else echo "PASS $$t"; fi; \
	done; test $$fail -eq 0

# Merge, annotate and check against the limits
coverage-report:
	@ls $(COV_BUILD)/data/*/*.dat > /dev/null 2>&1 || { echo "FAIL no coverage data in $(COV_BUILD)/data"; exit 1; }
	verilator_coverage --write $(COV_BUILD)/coverage.dat $(COV_BUILD)/data/*/*.dat
	@rm -rf $(COV_BUILD)/annotated
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/coverage.dat
	python3 dv/coverage/gsc_cov_report.py $(COV_BUILD)/coverage.dat --rtl $(RTL) \
	  --exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
	  --known-missed dv/coverage/known_missed.txt \
	  > $(COV_BUILD)/report.txt; status=$$?; cat $(COV_BUILD)/report.txt; exit $$status
