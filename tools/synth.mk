# Synthesis of the full and reduced builds at the ASAP7 slow corner

GATESYN ?= gatesyn
SYNTH_THREADS ?= $(shell nproc)
# The two core builds search harder (synthesize -effort high, about five
# times the time), which took the two-slice build from a 0.5% miss of the
# clock on the estimate to a pass. Unit runs and the unit layouts keep the
# script's default, medium, at which the layouts were made.
SYNTH_EFFORT ?= high
CORE_F ?= $(RTL)/gsc_core.f
REDUCED_TOP ?= $(RTL)/core/gsc_core_reduced.sv

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR ?= $(ASAP7_DIR)/lib/NLDM
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACROS := fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 \
  fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_2048x39 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
ASAP7_MACRO_LIBS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_SDC := syn/gsc_core.sdc
SYNTH_PKG := syn/asap7/gsc_asap7_pkg.sv
SYNTH_RAMS := syn/asap7/gsc_asap7_sp_column.sv syn/asap7/gsc_asap7_rf_column.sv \
  syn/asap7/gsc_ram_sp.sv syn/asap7/gsc_ram_1r1w.sv
SYNTH_UNITS := gsc_cta gsc_ras gsc_ifetch gsc_decode gsc_sched gsc_diverge gsc_gang \
  gsc_collector gsc_regfile gsc_exec gsc_lsu
SYNTH_DIR := $(BUILD)/synth

# Sources to add to the core list, for a unit that is not listed there yet
SYNTH_EXTRA ?=

# gatesyn tools/synth.tcl with the settings shared by both builds; the top,
# the file list and the results folder follow
SYNTH_RUN = $(GATESYN) tools/synth.tcl \
  sdc $(SYNTH_SDC) \
  libs "$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" \
  dont_use "$(SYNTH_DONT_USE)" \
  threads $(SYNTH_THREADS)
SYNTH_SUMMARY = python3 tools/synth_summary.py

.PHONY: synth synth-reduced synth-unit synth-list

# The behavioral RAM models are swapped for the ASAP7 macro mapping
synth-list:
	@mkdir -p $(SYNTH_DIR)
	@{ echo $(SYNTH_PKG); \
	   sed -e '/gsc_ram_sp\.sv/d' -e '/gsc_ram_1r1w\.sv/d' $(CORE_F); \
	   printf '%s\n' $(SYNTH_RAMS) $(SYNTH_EXTRA); } > $(SYNTH_DIR)/gsc_core_syn.f.$$$$ \
	  && mv -f $(SYNTH_DIR)/gsc_core_syn.f.$$$$ $(SYNTH_DIR)/gsc_core_syn.f

synth: synth-list
	@mkdir -p $(SYNTH_DIR)/gsc_core
	$(SYNTH_RUN) effort $(SYNTH_EFFORT) top gsc_core keep "$(SYNTH_UNITS)" files $(SYNTH_DIR)/gsc_core_syn.f out $(SYNTH_DIR)/gsc_core \
	  > $(SYNTH_DIR)/gsc_core/synth.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/gsc_core/synth.log; exit 1; }
	$(SYNTH_SUMMARY) $(SYNTH_DIR)/gsc_core

synth-reduced: synth-list
	@mkdir -p $(SYNTH_DIR)/gsc_core_reduced
	@{ cat $(SYNTH_DIR)/gsc_core_syn.f; echo $(REDUCED_TOP); } > $(SYNTH_DIR)/gsc_core_reduced_syn.f
	$(SYNTH_RUN) effort $(SYNTH_EFFORT) top gsc_core_reduced keep "$(SYNTH_UNITS)" files $(SYNTH_DIR)/gsc_core_reduced_syn.f \
	  out $(SYNTH_DIR)/gsc_core_reduced \
	  > $(SYNTH_DIR)/gsc_core_reduced/synth.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/gsc_core_reduced/synth.log; exit 1; }
	$(SYNTH_SUMMARY) $(SYNTH_DIR)/gsc_core_reduced

# One unit alone as the top, with its default configuration, for example
# make synth-unit UNIT=gsc_lsu
synth-unit: synth-list
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT to a module name"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/$(UNIT)
	$(SYNTH_RUN) top $(UNIT) files $(SYNTH_DIR)/gsc_core_syn.f out $(SYNTH_DIR)/$(UNIT) \
	  > $(SYNTH_DIR)/$(UNIT)/synth.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/$(UNIT)/synth.log; exit 1; }
	$(SYNTH_SUMMARY) $(SYNTH_DIR)/$(UNIT)
