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
.PHONY: formal-sim-team
formal: formal-sim-team
formal-sim-team: $(addprefix formal-team-,$(FV_SIM_UNITS))

formal-team-%:
	@mkdir -p $(BUILD)/formal-team/$*
	cd $(BUILD)/formal-team/$* && $(POPPY) sim -DFV_TOP=$(FV_TOP_$*) $(FV_DEFS_$*) --top gsc_fv_tb \
	  --seed 1 $(abspath $(FV_SIM_$*) formal/gsc_fv_tb.sv) +runs=40 +seed=1 > run.log 2>&1 \
	  || { tail -n 20 run.log; exit 1; }
	@! grep -q '^ERROR' $(BUILD)/formal-team/$*/run.log
	@tail -n 1 $(BUILD)/formal-team/$*/run.log | grep 'runs of .* no assertion failed$$'

# The RAS and LSU testbenches in the simulator, beside their Verilator runs.
# Each run must end with its own summary line and no failure.
UNIT_TESTS += unit-ras-sim unit-lsu-sim

.PHONY: unit-ras-sim unit-lsu-sim
unit-ras-sim:
	@mkdir -p $(BUILD)/unit/ras-sim
	cd $(BUILD)/unit/ras-sim && $(POPPY) sim $(abspath $(RAS_SOURCES)) --top tb_ras --seed 3 \
	  > run.log 2>&1 || { tail -n 20 run.log; exit 1; }
	@grep -q '^[0-9]* passed, 0 failed$$' $(BUILD)/unit/ras-sim/run.log
	@grep '^[0-9]* passed' $(BUILD)/unit/ras-sim/run.log

unit-lsu-sim:
	@mkdir -p $(BUILD)/unit/lsu-sim
	cd $(BUILD)/unit/lsu-sim && $(POPPY) sim $(abspath $(LSU_SOURCES)) --top tb_gsc_lsu --seed 1 \
	  +known_failing=$(abspath dv/known_failing.txt) > run.log 2>&1 || { tail -n 20 run.log; exit 1; }
	@grep -q '^[0-9]* passed, 0 failed, [0-9]* known failures$$' $(BUILD)/unit/lsu-sim/run.log
	@grep '^[0-9]* passed' $(BUILD)/unit/lsu-sim/run.log

include tools/synth.mk
include tools/gls.mk
include tools/layout.mk
