# Watershed-RDC build and test entry points

SHELL       := /bin/bash
BUILD       ?= build
TOP         ?= wrc_top
RTL_DIR     ?= rtl
RTL_F       := $(RTL_DIR)/wrc_top.f
SIM_F       := $(RTL_DIR)/wrc_sim.f
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
JOBS        ?= $(shell nproc)
FLOW_HOME   ?= /opt/orfs/flow
export TMPDIR := /tmp

# verilated c++ goes through ccache when it is there, so an unchanged file is not compiled again
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE          := ccache
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR    := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# ungrouped c++ files, so that the files do not depend on the job count and ccache can match them;
# -O1 compiles faster than verilator's default -Os and runs faster
VERILATOR_SIM_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
	-I$(RTL_DIR) -j $(JOBS) --build-jobs $(JOBS) --output-groups 0 \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1

# Tests whose simulation takes about a second compile without optimization. Their build is
# nearly all of their time, and that of their mutants, and -O0 roughly halves it.
QUICK_BUILD_TESTS := regs_unit regs_ram eqfr_equalizer eqfr_framer noise_unit_stats noise_unit_ta \
	fe_aligner_smoke bank_llr_out sova_tables sova_engine unit_aligner unit_equalizer unit_framer \
	unit_frontend unit_sample_buffer unit_ext_in
$(addprefix test-,$(QUICK_BUILD_TESTS)): VERILATOR_SIM_FLAGS += -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

TESTS :=

.PHONY: all lint lint-verilator lint-slang elab test mutants synth clean

all: lint elab test

include $(sort $(wildcard dv/mk/*.mk))

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -I$(RTL_DIR) $(RTL_DIR)/wrc_waivers.vlt -F $(RTL_F) -F $(SIM_F) --top-module $(TOP)

# slang waivers:
#   wrc_defs.vh is included whole into every module, which uses only part of it
#   unused-but-set-net: the unused_ok nets gather deliberately unread signals
#   unused-port: s_apb_pprot is ignored by the specification
#   unused-def: wrc_ram_sp has no user until the sample buffer is built
SLANG_WAIVERS := --suppress-warnings $(RTL_DIR)/wrc_defs.vh -Wno-unused-but-set-net \
	-Wno-unused-port -Wno-unused-def

lint-slang:
	$(SLANG) -I$(RTL_DIR) -F $(RTL_F) -F $(SIM_F) --top $(TOP) -Weverything $(SLANG_WAIVERS) -Werror

elab:
	@mkdir -p $(BUILD)/elab
	ELAB_DIR=$(BUILD)/elab $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

test:
	@mkdir -p $(BUILD)/results
	@bash dv/scripts/run_tests.sh $(TESTS)

clean:
	rm -rf $(BUILD)

mutants:
	@bash dv/mutants/run.sh

# synthesis in the stock flow unit by unit from one config and sdc, then timing at the slow corner,
# outside ci; the engine is synthesized once and left out of the bank as a black box
SYN_WORK  := $(abspath $(BUILD))/syn
SYN_UNITS := wrc_frontend wrc_timing wrc_aligner wrc_equalizer wrc_framer wrc_regs wrc_ext_in \
	wrc_sova_engine wrc_detector_bank
SYN_FLOW   = env -u MAKEFLAGS make -s -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(SYN_WORK)/$(1) DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1)

.PHONY: $(addprefix synth-,$(SYN_UNITS))

synth: $(addprefix synth-,$(SYN_UNITS))
	python3 syn/report.py $(SYN_WORK) $(SYN_UNITS) >$(SYN_WORK)/summary.txt
	@cat $(SYN_WORK)/summary.txt

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@mkdir -p $(SYN_WORK)/$*
	$(call SYN_FLOW,$*) clean_synth synth >$(SYN_WORK)/$*/flow.log 2>&1 \
		|| { tail -n 30 $(SYN_WORK)/$*/flow.log; exit 1; }
	SYN_WORK=$(SYN_WORK)/$* SYN_TOP=$* SYN_LIBS="$$($(call SYN_FLOW,$*) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
		sta -no_init -exit syn/timing.tcl >$(SYN_WORK)/$*/sta.log 2>&1 \
		|| { tail -n 30 $(SYN_WORK)/$*/sta.log; exit 1; }
