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

include tools/synth.mk
