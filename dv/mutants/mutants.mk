# One-line RTL mutants, each applied to its own copy of the tree and run against its test

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_BUILD := $(BUILD)/mutants
# The unmutated builds sit where make test puts its own, so that the relative
# paths in their objects hold in every mutant's copy
MUTANT_REFERENCE := $(BUILD)
MUTANT_JOBS ?= 4
MUTANT_BUILD_LIMIT ?= 2400
MUTANT_RUN_LIMIT ?= 1200
MUTANT_IDS ?= $(shell python3 dv/mutants/mutants.py --table $(MUTANT_TABLE) ids)
MUTANT_SCRIPT := python3 dv/mutants/mutants.py --table $(MUTANT_TABLE)
comma := ,

.PHONY: mutants mutants-run mutants-record

# Every mutant builds its test without inlining, so each module keeps C++
# files of its own. The unmutated builds that make test has not left are made
# with the same command, so they seed every mutant's build folder and fill
# the compiler cache with the objects of every module the mutant leaves alone.
mutants:
	@rm -rf $(MUTANT_BUILD)
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory -j $(MUTANT_JOBS) BUILD=$(abspath $(MUTANT_REFERENCE)) \
	  VERILATOR="$(VERILATOR) -fno-inline" \
	  $(addprefix $(abspath $(MUTANT_REFERENCE))/,$(shell $(MUTANT_SCRIPT) binaries)) \
	  > $(BUILD)/mutants-reference.log 2>&1 || { tail -n 40 $(BUILD)/mutants-reference.log; exit 1; }
	@$(MAKE) --no-print-directory mutants-run
	@$(MUTANT_SCRIPT) report --build $(MUTANT_BUILD)

# Reruns some rows into the last run's folder, for example MUTANT_IDS=05,12
mutants-run:
	@mkdir -p $(MUTANT_BUILD)
	@printf '%s\n' $(subst $(comma), ,$(MUTANT_IDS)) | xargs -P $(MUTANT_JOBS) -I{} \
	  $(MUTANT_SCRIPT) run {} --build $(MUTANT_BUILD) --reference $(abspath $(MUTANT_REFERENCE)) \
	  --build-limit $(MUTANT_BUILD_LIMIT) --run-limit $(MUTANT_RUN_LIMIT) --verilator "$(VERILATOR)"

# Writes the outcomes of the last run into the result column
mutants-record:
	@$(MUTANT_SCRIPT) report --build $(MUTANT_BUILD) --record
