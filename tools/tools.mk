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

# The formal wrappers' concurrent properties in the simulator, one random run
# per unit; a run that does not end, or that reports an error, fails
.PHONY: formal-sim-poppy
formal: formal-sim-poppy
formal-sim-poppy: $(addprefix formal-poppy-,$(FV_SIM_UNITS))

formal-poppy-%:
	@mkdir -p $(BUILD)/formal-poppy/$*
	cd $(BUILD)/formal-poppy/$* && $(POPPY) sim -DFV_TOP=$(FV_TOP_$*) $(FV_DEFS_$*) --top gsc_fv_tb \
	  --seed 1 $(abspath $(FV_SIM_$*) formal/gsc_fv_tb.sv) +runs=40 +seed=1 > run.log 2>&1 \
	  || { tail -n 20 run.log; exit 1; }
	@! grep -q '^ERROR' $(BUILD)/formal-poppy/$*/run.log
	@tail -n 1 $(BUILD)/formal-poppy/$*/run.log | grep 'runs of .* no assertion failed$$'

include tools/synth.mk
