# Steps run by the team's synthesis, layout, simulation and equivalence tools

GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab

# Elaboration check of both builds: no latch, loop, undriven or multiply
# driven net
elab:
	$(GATESYN) lint --top gsc_core --rules chip --no-latches -f $(CORE_F)
	$(GATESYN) lint --top gsc_core_reduced --rules chip --no-latches -f $(CORE_F) $(REDUCED_TOP)

.PHONY: tools-check
tools-check:
	@for tool in $(GATESYN) $(POPPY); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# The exec testbench in the simulator, beside its Verilator run
UNIT_TESTS += unit-exec-sim

.PHONY: unit-exec-sim
unit-exec-sim:
	@mkdir -p $(BUILD)/unit/exec-sim
	cd $(BUILD)/unit/exec-sim && $(POPPY) sim $(abspath $(EXEC_SOURCES) $(EXEC_MODEL)) \
	  --top tb_exec --seed 1 +vectors=100000 +seed=1

include tools/synth.mk
include tools/layout.mk
