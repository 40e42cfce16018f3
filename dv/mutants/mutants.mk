# One-line RTL mutants, each applied to its own copy of the tree and run against its test

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 480
MUTANT_IDS ?= $(shell python3 dv/mutants/mutants.py --table $(MUTANT_TABLE) ids)
MUTANT_SCRIPT := python3 dv/mutants/mutants.py --table $(MUTANT_TABLE)
comma := ,

.PHONY: mutants mutants-run mutants-record

mutants:
	@rm -rf $(MUTANT_BUILD)
	@$(MAKE) --no-print-directory mutants-run
	@$(MUTANT_SCRIPT) report --build $(MUTANT_BUILD)

# Reruns some rows into the last run's folder, for example MUTANT_IDS=05,12
mutants-run:
	@mkdir -p $(MUTANT_BUILD)
	@printf '%s\n' $(subst $(comma), ,$(MUTANT_IDS)) | xargs -P $(MUTANT_JOBS) -I{} \
	  $(MUTANT_SCRIPT) run {} --build $(MUTANT_BUILD) --timeout $(MUTANT_TIMEOUT)

# Writes the outcomes of the last run into the result column
mutants-record:
	@$(MUTANT_SCRIPT) report --build $(MUTANT_BUILD) --record
