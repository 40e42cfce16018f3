# Front end: decoder, I-cache and issue tests

UNIT_TESTS += unit-fe

FE_BUILD := $(BUILD)/unit/fe
FE_FLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Idv/unit/fe \
            -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
FE_DECODE := $(RTL)/pkg/gsc_pkg.sv $(RTL)/common/gsc_rr_arb.sv $(RTL)/decode/gsc_decode_instr.sv \
             $(RTL)/decode/gsc_decode_pair.sv $(RTL)/decode/gsc_decode_gang.sv \
             $(RTL)/decode/gsc_decode_issue.sv $(RTL)/decode/gsc_decode_sb.sv \
             $(RTL)/decode/gsc_decode_fault.sv $(RTL)/decode/gsc_decode_adv.sv \
             $(RTL)/decode/gsc_decode.sv

# Each testbench reads only the modules below it, so that a change to one
# module rebuilds only the testbenches that contain it
FE_TESTS := tb_decode_instr tb_ifetch tb_issue tb_decode_lsplit tb_decode_fault tb_sched_turns \
            tb_sched_claim
FE_SOURCES_tb_decode_instr := $(RTL)/pkg/gsc_pkg.sv $(RTL)/decode/gsc_decode_instr.sv
FE_SOURCES_tb_ifetch := $(RTL)/pkg/gsc_pkg.sv $(RTL)/common/gsc_rr_arb.sv $(RTL)/common/gsc_ram_1r1w.sv \
                        $(RTL)/ifetch/gsc_ifetch.sv
FE_SOURCES_tb_issue := $(FE_DECODE) $(RTL)/sched/gsc_sched.sv
FE_SOURCES_tb_decode_lsplit := $(FE_DECODE)
FE_SOURCES_tb_decode_fault := $(FE_DECODE)
FE_SOURCES_tb_sched_turns := $(RTL)/pkg/gsc_pkg.sv $(RTL)/common/gsc_rr_arb.sv $(RTL)/sched/gsc_sched.sv
FE_SOURCES_tb_sched_claim := $(RTL)/pkg/gsc_pkg.sv $(RTL)/common/gsc_rr_arb.sv $(RTL)/sched/gsc_sched.sv

# The shared set-up of each design under test, read through `include
FE_INCLUDES_tb_issue := dv/unit/fe/decode_dut.svh
FE_INCLUDES_tb_decode_lsplit := dv/unit/fe/decode_dut.svh
FE_INCLUDES_tb_decode_fault := dv/unit/fe/decode_dut.svh
FE_INCLUDES_tb_sched_turns := dv/unit/fe/sched_dut.svh
FE_INCLUDES_tb_sched_claim := dv/unit/fe/sched_dut.svh

define fe_build_rule
$(FE_BUILD)/$(1)/$(1): dv/unit/fe/$(1).sv $(FE_SOURCES_$(1)) $(FE_INCLUDES_$(1))
	@mkdir -p $(FE_BUILD)/$(1)
	$(VERILATOR) $(FE_FLAGS) --top-module $(1) -Mdir $(FE_BUILD)/$(1) -o $(1) \
	  $(FE_SOURCES_$(1)) dv/unit/fe/$(1).sv
endef

$(foreach t,$(FE_TESTS),$(eval $(call fe_build_rule,$(t))))

# Each testbench ends with its own summary line; the simulator's closing note is dropped
unit-fe: SHELL := /bin/bash
unit-fe: $(foreach t,$(FE_TESTS),$(FE_BUILD)/$(t)/$(t))
	@status=0; \
	for t in $(FE_TESTS); do \
	  set -o pipefail; \
	  $(FE_BUILD)/$$t/$$t +verilator+quiet +known_failing=dv/known_failing.txt | grep -v 'Verilog \$$finish' || status=1; \
	done; \
	exit $$status

.PHONY: unit-fe
