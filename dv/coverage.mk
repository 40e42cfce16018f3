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

# The simulators of make test, rebuilt when a cover point changes
$(COV_BUILD)/top/gsc_sim $(COV_BUILD)/top-reduced/gsc_sim: $(COV_SOURCES)

.PHONY: coverage coverage-build coverage-top coverage-unit coverage-report

coverage: coverage-build
	@rm -rf $(COV_BUILD)/data $(COV_BUILD)/unit
	@mkdir -p $(COV_BUILD)/data
	@$(MAKE) --no-print-directory coverage-unit coverage-top
	@$(MAKE) --no-print-directory coverage-report

coverage-build:
	@mkdir -p $(COV_BUILD)
	$(MAKE) --no-print-directory build-top build-top-reduced TOP_BUILD=$(COV_BUILD)/top \
	  VERILATOR="$(COV_VERILATOR)"

# The system lists of make test, with the seeds of TOP_SEEDS
coverage-top:
	@cat dv/tests/ci_tests.txt dv/tests/reduced_tests.txt > $(COV_BUILD)/test_list.txt
	GSC_COV_DIR=$(COV_DIR)/data sh dv/tests/run_tests.sh $(COV_BUILD)/top/gsc_sim $(COV_BUILD)/test_list.txt \
	  dv/tests/known_failing.txt $(COV_BUILD)/results $(TOP_JOBS) "$(TOP_SEEDS)" \
	  $(COV_BUILD)/top-reduced/gsc_sim > $(COV_BUILD)/results.log 2>&1; \
	  status=$$?; tail -n 3 $(COV_BUILD)/results.log; exit $$status

# Each unit testbench with its own make rule, built again with coverage
coverage-unit:
	@mkdir -p $(COV_BUILD)/unit
	@printf '%s\n' $(COV_UNITS) | xargs -P $(COV_UNIT_JOBS) -I{} sh -c \
	  'GSC_COV_DIR=$(COV_DIR)/data $(MAKE) --no-print-directory {} BUILD=$(COV_DIR)/unit \
	   VERILATOR="$(COV_VERILATOR)" > $(COV_BUILD)/unit/{}.log 2>&1; echo $$? > $(COV_BUILD)/unit/{}.rc'
	@fail=0; for t in $(COV_UNITS); do \
	  if [ "$$(cat $(COV_BUILD)/unit/$$t.rc 2>/dev/null)" = 0 ]; then echo "PASS $$t"; \
	  else fail=1; echo "FAIL $$t"; tail -n 20 $(COV_BUILD)/unit/$$t.log; fi; \
	done; test $$fail -eq 0

# Merge, annotate and check against the limits
coverage-report:
	@ls $(COV_BUILD)/data/*.dat > /dev/null 2>&1 || { echo "FAIL no coverage data in $(COV_BUILD)/data"; exit 1; }
	verilator_coverage --write $(COV_BUILD)/coverage.dat $(COV_BUILD)/data/*.dat
	@rm -rf $(COV_BUILD)/annotated
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/coverage.dat
	python3 dv/coverage/gsc_cov_report.py $(COV_BUILD)/coverage.dat --rtl $(RTL) \
	  --exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
	  > $(COV_BUILD)/report.txt; status=$$?; cat $(COV_BUILD)/report.txt; exit $$status
