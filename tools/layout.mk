# Unit layouts of the reduced build: gatesyn, the stock flow on laypnr, eqcheck

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
FLOW_HOME ?= /opt/orfs/flow
PNR_CORES ?= 3
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CONFIG := $(abspath syn/layout/config.mk)

# Smallest first. The LSU is laid out as its sub-units, because its 284
# macros are more than one floorplan routes; the L1 holds the write table.
PNR_LSU_UNITS := gsc_lsu_input gsc_lsu_coalesce gsc_lsu_smem gsc_lsu_l1 gsc_lsu_write \
  gsc_lsu_axi gsc_lsu_return
PNR_UNITS ?= gsc_sched gsc_sched_s1 gsc_gang gsc_ifetch gsc_ras gsc_cta gsc_diverge \
  gsc_collector gsc_collector_s1 gsc_regfile gsc_regfile_s1 gsc_exec gsc_exec_s1 gsc_decode \
  $(PNR_LSU_UNITS)

# Macro shapes laid out alone, one macro behind its wrapper column with
# registered ports (syn/layout/gsc_macro_trial.sv)
PNR_MACRO_SHAPES := fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46 fakeram7_128x64
PNR_MACRO_fakeregfile_64x64 := Regfile64x64
PNR_MACRO_fakeregfile_128x64 := Regfile128x64
PNR_MACRO_fakeregfile_32x46 := Regfile32x46
PNR_MACRO_fakeram7_128x64 := Ram128x64
PNR_MACRO_UNITS := $(addprefix macro_,$(PNR_MACRO_SHAPES))
PNR_ALL_UNITS := $(PNR_UNITS) $(PNR_MACRO_UNITS)

# The module behind each unit name; a name ending in _s1 is slice 1 of a
# unit built once per slice
PNR_TOP = $(if $(filter macro_%,$1),gsc_macro_trial,$(patsubst %_s1,%,$1))

# Parameters each unit has in gsc_core_reduced
PNR_PARAMETERS = $(if $(filter macro_%,$1),Macro=gsc_asap7_pkg::$(PNR_MACRO_$(1:macro_%=%)),\
  $(if $(filter $(PNR_NO_CFG),$1),,Cfg=gsc_pkg::GscReducedCfg) $(PNR_PARAMETERS_$1))
PNR_NO_CFG := gsc_lsu_input gsc_lsu_coalesce gsc_lsu_return
PNR_PARAMETERS_gsc_ras := NumErrSources=8+gsc_pkg::FetchErrSources+2*gsc_pkg::MaxSlices+gsc_pkg::NumBanks*gsc_pkg::MaxSlices+gsc_pkg::AxiChannels
PNR_PARAMETERS_gsc_sched := Slice=0
PNR_PARAMETERS_gsc_collector := Slice=0
PNR_PARAMETERS_gsc_regfile := Slice=0
PNR_PARAMETERS_gsc_exec := Slice=0
PNR_PARAMETERS_gsc_sched_s1 := Slice=1
PNR_PARAMETERS_gsc_collector_s1 := Slice=1
PNR_PARAMETERS_gsc_regfile_s1 := Slice=1
PNR_PARAMETERS_gsc_exec_s1 := Slice=1

PNR_LIBS := $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)
ASAP7_FAST_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_FF_nldm_211120.lib.gz \
  INVBUF_RVT_FF_nldm_220122.lib.gz \
  OA_RVT_FF_nldm_211120.lib.gz \
  SEQ_RVT_FF_nldm_220123.lib \
  SIMPLE_RVT_FF_nldm_211120.lib.gz)

# The assembled two-slice core. The write table's own layout is left out,
# because the L1's layout contains it.
PNR_ASSEMBLY_UNITS := $(filter-out gsc_lsu_write,$(PNR_UNITS))
PNR_ASSEMBLY_DIR := $(PNR_DIR)/assembly
PNR_ASSEMBLY_PATHS ?= 20
# gsc_ras and gsc_lsu_axi take type parameters, which a black box cannot, so
# they are kept whole with the ports of their text and replaced afterwards
PNR_ASSEMBLY_KEPT := gsc_ras gsc_lsu_axi
PNR_ASSEMBLY_BOXES := $(filter-out $(PNR_ASSEMBLY_KEPT),$(sort $(foreach unit,$(PNR_ASSEMBLY_UNITS),$(call PNR_TOP,$(unit)))))
PNR_ASSEMBLY_ENV := ASSEMBLY_DIR=$(PNR_ASSEMBLY_DIR) ASSEMBLY_TOP=gsc_core_reduced \
  ASSEMBLY_SDC=$(abspath $(SYNTH_SDC)) ASSEMBLY_PATHS=$(PNR_ASSEMBLY_PATHS) PLATFORM_DIR=$(ASAP7_DIR) \
  TECH_LEF=$(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef SC_LEF=$(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  MACRO_LEFS="$(foreach macro,$(ASAP7_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)" \
  WC_LIB_FILES="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" BC_LIB_FILES="$(ASAP7_FAST_LIBS) $(ASAP7_MACRO_LIBS)"
space := $(subst ,, )
comma := ,

.PHONY: pnr pnr-table pnr-macros pnr-macros-table pnr-list pnr-assembly \
  $(foreach step,pnr pnr-synth pnr-layout pnr-eq,$(addprefix $(step)-,$(PNR_ALL_UNITS)))

pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	$(MAKE) --no-print-directory pnr-table; \
	$(MAKE) --no-print-directory pnr-assembly || status=1; exit $$status

pnr-table:
	python3 syn/layout/check_layout.py --table $(PNR_DIR) $(PNR_UNITS)

pnr-macros:
	@status=0; for unit in $(PNR_MACRO_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	$(MAKE) --no-print-directory pnr-macros-table; exit $$status

pnr-macros-table:
	python3 syn/layout/check_layout.py --table $(PNR_DIR) $(PNR_MACRO_UNITS)

# The synthesis list with the macro trial added. Both lists are replaced by
# a rename, because units run side by side read them while another writes.
pnr-list: synth-list
	@mkdir -p $(PNR_DIR)
	@{ cat $(SYNTH_DIR)/gsc_core_syn.f; echo syn/layout/gsc_macro_trial.sv; } > $(PNR_DIR)/pnr_syn.f.$$$$ \
	  && mv -f $(PNR_DIR)/pnr_syn.f.$$$$ $(PNR_DIR)/pnr_syn.f

# Each unit runs in three steps, which can also be run alone
$(addprefix pnr-,$(PNR_ALL_UNITS)): pnr-%:
	$(MAKE) --no-print-directory pnr-synth-$*
	$(MAKE) --no-print-directory pnr-layout-$*
	$(MAKE) --no-print-directory pnr-eq-$*

# Synthesis with the unit's parameters of the reduced build
$(addprefix pnr-synth-,$(PNR_ALL_UNITS)): SYNTH_THREADS = $(PNR_CORES)
$(addprefix pnr-synth-,$(PNR_ALL_UNITS)): pnr-synth-%: pnr-list
	@rm -rf $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/stages
	@mkdir -p $(PNR_DIR)/$*/synth
	$(SYNTH_RUN) top $(call PNR_TOP,$*) parameters "$(call PNR_PARAMETERS,$*)" sdc syn/layout/gsc_unit.sdc \
	  files $(PNR_DIR)/pnr_syn.f out $(PNR_DIR)/$*/synth stages $(PNR_DIR)/$*/stages \
	  > $(PNR_DIR)/$*/synth/synth.log 2>&1 || { tail -n 40 $(PNR_DIR)/$*/synth/synth.log; exit 1; }

# Layout in the stock flow, then its reports read back. A hook after the
# floorplan aligns the port clock with the unit's tree, because the flow's
# PNR_ALIGN_VIRTUAL_CLOCKS=1 left its latency at 0. The alignment is kept in
# the .odb and follows each corner's own mode (syn/layout/corner_modes.tcl).
$(addprefix pnr-layout-,$(PNR_ALL_UNITS)): pnr-layout-%:
	@rm -rf $(PNR_DIR)/$*/flow
	@mkdir -p $(PNR_DIR)/$*/flow
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  DESIGN_NAME=$(call PNR_TOP,$*) DESIGN_NICKNAME=$* \
	  WORK_HOME=$(PNR_DIR)/$*/flow SYNTH_NETLIST_FILES=$(PNR_DIR)/$*/synth/$(call PNR_TOP,$*).v \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
	  POST_FLOORPLAN_TCL=$(abspath tools/layout_ports.tcl) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/$*/flow.log; exit 1; }
	python3 syn/layout/check_layout.py $(PNR_DIR)/$*/flow $* > $(PNR_DIR)/$*/check.txt; \
	  status=$$?; cat $(PNR_DIR)/$*/check.txt; exit $$status

# Equivalence of the routed netlist with the RTL, macros compared at their pins
$(addprefix pnr-eq-,$(PNR_ALL_UNITS)): pnr-eq-%: pnr-list
	@rm -rf $(PNR_DIR)/$*/eq
	@mkdir -p $(PNR_DIR)/$*/eq/in
	$(GATESYN) ref --top $(call PNR_TOP,$*) $(addprefix -G ,$(call PNR_PARAMETERS,$*)) $(addprefix --lib ,$(PNR_LIBS)) \
	  -o $(PNR_DIR)/$*/eq/in/ref.v --findings $(PNR_DIR)/$*/eq/in/findings.txt \
	  $$(grep -v '^//' $(PNR_DIR)/pnr_syn.f) > $(PNR_DIR)/$*/eq/ref.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/$*/eq/ref.log; exit 1; }
	cp $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/eq/in/final.v
	cp -r $(PNR_DIR)/$*/stages $(PNR_DIR)/$*/eq/in/stages
	printf '%s\n' "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/final.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(call PNR_TOP,$*)'" \
	  "verilog_design2_top: '$(call PNR_TOP,$*)'" \
	  "liberty_files: [$(subst $(space),$(comma) ,$(strip $(PNR_LIBS)))]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "hints: ['in/stages']" \
	  "budget_wall_s: 3600" > $(PNR_DIR)/$*/eq/job.yaml
	cd $(PNR_DIR)/$*/eq && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	  echo $$? > equivalence.rc; tail -n 5 eqcheck.log; test $$(cat equivalence.rc) = 0

# Timing of the assembled core from the routed units: the glue synthesized
# with the units as boxes, buffered, then linked with every routed netlist
# and its parasitics, one corner per run to save memory
pnr-assembly: SYNTH_THREADS = $(PNR_CORES)
pnr-assembly: pnr-list
	@rm -rf $(PNR_ASSEMBLY_DIR)
	@mkdir -p $(PNR_ASSEMBLY_DIR)/glue
	@{ cat $(PNR_DIR)/pnr_syn.f; echo $(REDUCED_TOP); } > $(PNR_ASSEMBLY_DIR)/glue.f
	$(SYNTH_RUN) top gsc_core_reduced blackboxes "$(PNR_ASSEMBLY_BOXES)" kept_ports "$(PNR_ASSEMBLY_KEPT)" \
	  files $(PNR_ASSEMBLY_DIR)/glue.f out $(PNR_ASSEMBLY_DIR)/glue \
	  > $(PNR_ASSEMBLY_DIR)/glue/synth.log 2>&1 || { tail -n 40 $(PNR_ASSEMBLY_DIR)/glue/synth.log; exit 1; }
	python3 syn/layout/assembly_netlist.py --glue $(PNR_ASSEMBLY_DIR)/glue/gsc_core_reduced.v \
	  --top gsc_core_reduced --pnr $(PNR_DIR) --out $(PNR_ASSEMBLY_DIR) $(PNR_ASSEMBLY_UNITS) \
	  > $(PNR_ASSEMBLY_DIR)/instances.txt
	$(PNR_ASSEMBLY_ENV) $(LAYPNR) -exit -no_splash -threads $(PNR_CORES) syn/layout/assembly_glue.tcl \
	  > $(PNR_ASSEMBLY_DIR)/glue.log 2>&1 || { tail -n 20 $(PNR_ASSEMBLY_DIR)/glue.log; exit 1; }
	for corner in WC BC; do \
	  $(PNR_ASSEMBLY_ENV) ASSEMBLY_CORNER=$$corner $(LAYPNR) -exit -no_splash -threads $(PNR_CORES) \
	    syn/layout/assembly_timing.tcl > $(PNR_ASSEMBLY_DIR)/timing_$$corner.log 2>&1 \
	    || { tail -n 20 $(PNR_ASSEMBLY_DIR)/timing_$$corner.log; exit 1; }; done
	python3 syn/layout/check_layout.py --assembly $(PNR_ASSEMBLY_DIR) $(PNR_ASSEMBLY_UNITS) \
	  > $(PNR_ASSEMBLY_DIR)/check.txt; status=$$?; cat $(PNR_ASSEMBLY_DIR)/check.txt; exit $$status
