# Formal proofs and a random simulation run of their properties

SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal
FORMAL_SIM_BUILD := $(BUILD)/formal-sim
FORMAL_JOBS ?= 2

# unit:task, one proof each. formal/known_failing.txt names the expected
# failures, each with its reason.
FORMAL_PROOFS := coll_arb:prove coll_arb:calm coll_arb:order coll_arb:read_bound coll_arb:busy_rewrite coll_arb:scrub_bound gang:arb \
  gang:table_apart gang:table diverge:bmc diverge:sched decode_gang:equiv

FV_SIM_UNITS := coll_arb gang diverge diverge_sched decode_gang
FV_SIM_coll_arb := $(RTL)/pkg/gsc_pkg.sv $(RTL)/regfile/gsc_rf_pkg.sv $(RTL)/common/gsc_fifo.sv \
  $(RTL)/collector/gsc_coll_arb.sv formal/coll_arb/gsc_coll_arb_fv.sv
FV_SIM_gang := $(RTL)/pkg/gsc_pkg.sv $(RTL)/common/gsc_rr_arb.sv $(RTL)/gang/gsc_gang_arb.sv \
  $(RTL)/gang/gsc_gang.sv formal/gang/gsc_gang_fv.sv
FV_SIM_diverge := $(RTL)/pkg/gsc_pkg.sv $(RTL)/pkg/gsc_secded_pkg.sv $(RTL)/diverge/gsc_diverge_pkg.sv \
  $(RTL)/common/gsc_rr_arb.sv $(RTL)/common/gsc_ram_1r1w.sv $(RTL)/common/gsc_secded_enc.sv \
  $(RTL)/common/gsc_secded_dec.sv $(RTL)/diverge/gsc_diverge_select.sv $(RTL)/diverge/gsc_diverge_table.sv \
  formal/diverge/gsc_diverge_table_fv.sv
FV_SIM_diverge_sched := $(FV_SIM_diverge)
FV_SIM_decode_gang := $(RTL)/pkg/gsc_pkg.sv $(RTL)/common/gsc_rr_arb.sv $(RTL)/decode/gsc_decode_gang.sv \
  formal/decode_gang/gsc_decode_gang_ref.sv formal/decode_gang/gsc_decode_gang_fv.sv
# Every property group of the arbiter's proof tasks, in one form and the other
FV_DEFS_coll_arb := -DFV_BASE_PROPS -DFV_ORDER_PROPS -DFV_CALM_PROPS -DFV_READ_PROPS \
  -DFV_BUSY_REWRITE -DFV_LOCK_LEMMAS
FV_DEFS_diverge_sched := -DFV_SCHED
FV_TOP_coll_arb := gsc_coll_arb_fv
FV_TOP_gang := gsc_gang_fv
FV_TOP_diverge := gsc_diverge_table_fv
FV_TOP_diverge_sched := gsc_diverge_table_fv
FV_TOP_decode_gang := gsc_decode_gang_fv


.PHONY: formal-proofs formal-sim $(addprefix formal-sim-,$(FV_SIM_UNITS))

formal-proofs:
	@command -v $(SBY) >/dev/null || { echo "missing tool: $(SBY)"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(FORMAL_PROOFS) | \
	  xargs -P $(FORMAL_JOBS) -I{} sh formal/run_proof.sh {} $(abspath $(FORMAL_BUILD)) $(SBY)
	@fail=0; \
	for proof in $(FORMAL_PROOFS); do \
	  name=$$(echo $$proof | tr : _); \
	  set -- $$(cat $(FORMAL_BUILD)/$$name.result 2>/dev/null || echo ERROR 0); \
	  if [ "$$1" = PASS ]; then echo "PASS $$proof ($$2 s)"; \
	  elif awk '{print $$1}' formal/known_failing.txt | grep -qx "$$proof"; then echo "KNOWN FAIL $$proof ($$1, $$2 s)"; \
	  else fail=$$((fail+1)); echo "FAIL $$proof ($$1, $$2 s)"; tail -n 15 $(FORMAL_BUILD)/$$name.log; fi; \
	done; \
	test $$fail -eq 0

formal-sim: $(addprefix formal-sim-,$(FV_SIM_UNITS))

$(addprefix formal-sim-,$(FV_SIM_UNITS)): formal-sim-%:
	@mkdir -p $(FORMAL_SIM_BUILD)/$*
	$(VERILATOR) --binary --timing --assert --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
	  -DFV_TOP=$(FV_TOP_$*) $(FV_DEFS_$*) --top-module gsc_fv_tb -Mdir $(FORMAL_SIM_BUILD)/$*/obj \
	  $(FV_SIM_$*) formal/gsc_fv_tb.sv > $(FORMAL_SIM_BUILD)/$*/build.log 2>&1 \
	  || { tail -40 $(FORMAL_SIM_BUILD)/$*/build.log; exit 1; }
	$(FORMAL_SIM_BUILD)/$*/obj/Vgsc_fv_tb +runs=40 +seed=1 | grep -v '^- ' | tee $(FORMAL_SIM_BUILD)/$*/run.log
	@tail -1 $(FORMAL_SIM_BUILD)/$*/run.log | grep -q 'no assertion failed$$'
