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

# synthesis in the stock flow from one config and sdc, then timing at the slow corner, outside ci.
# synth runs every unit of wrc_top on its own, one at a time, and then times the whole design from
# a top run that keeps the units as black boxes, linked from their netlists (wrc_top_linked).
# the bank links its engine the same way. synth-top runs the whole design in one flow run.
# each flow run is capped in memory (kilobytes) and wall-clock time, and a capped run fails.
SYN_WORK         := $(abspath $(BUILD))/syn
SYN_UNITS        := wrc_frontend wrc_timing wrc_equalizer wrc_aligner wrc_framer wrc_sample_buffer \
	wrc_ext_in wrc_regs wrc_noise_stats wrc_sova_engine wrc_detector_bank
SYN_TOP_UNITS    := $(filter-out wrc_sova_engine,$(SYN_UNITS))
SYN_MEMORY_LIMIT ?= 14000000
SYN_TIME_LIMIT   ?= 150m

# runs whose black boxes are linked from other runs' netlists. openroad has no master for a black
# box, so these runs stop at the netlist and leave out the flow's database step.
SYN_LINKS_wrc_detector_bank := wrc_sova_engine
SYN_LINKS_wrc_top_linked    := $(SYN_UNITS)
SYN_NETLIST = $(SYN_WORK)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
syn_comma   := ,
syn_space   := $(subst x, ,x)
SYN_REPORT_ARGS = $(foreach run,$(1),$(run)$(if $(SYN_LINKS_$(run)),:$(subst $(syn_space),$(syn_comma),$(strip $(SYN_LINKS_$(run))))))

# $(1) run name, $(2) top module, $(3) more flow variables
SYN_FLOW = env -u MAKEFLAGS make -s -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(SYN_WORK)/$(1) DESIGN_NAME=$(2) DESIGN_NICKNAME=$(1) $(3)

define syn_run
	@mkdir -p $(SYN_WORK)/$(1)
	ulimit -v $(SYN_MEMORY_LIMIT); timeout $(SYN_TIME_LIMIT) $(call SYN_FLOW,$(1),$(2),$(3)) clean_synth \
		$(if $(SYN_LINKS_$(1)),$(call SYN_NETLIST,$(1)),synth) \
		>$(SYN_WORK)/$(1)/flow.log 2>&1 || { tail -n 30 $(SYN_WORK)/$(1)/flow.log; exit 1; }
	$(call syn_timing,$(1),$(2))
endef

define syn_timing
	SYN_WORK=$(SYN_WORK)/$(1) SYN_TOP=$(2) SYN_NICKNAME=$(1) \
		SYN_NETLISTS="$(foreach run,$(SYN_LINKS_$(1)),$(call SYN_NETLIST,$(run)))" \
		SYN_LIBS="$$($(call SYN_FLOW,$(1),$(2)) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
		sta -no_init -exit syn/timing.tcl >$(SYN_WORK)/$(1)/sta.log 2>&1 \
		|| { tail -n 30 $(SYN_WORK)/$(1)/sta.log; exit 1; }
endef

.PHONY: synth-top synth-summary $(addprefix synth-,$(SYN_UNITS) wrc_top_linked wrc_top)

synth: $(addprefix synth-,$(SYN_UNITS) wrc_top_linked)
	$(MAKE) --no-print-directory synth-summary

synth-summary:
	python3 syn/report.py $(SYN_WORK) $(call SYN_REPORT_ARGS,$(SYN_UNITS) wrc_top_linked) >$(SYN_WORK)/summary.txt \
		|| { cat $(SYN_WORK)/summary.txt; exit 1; }
	@cat $(SYN_WORK)/summary.txt

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	$(call syn_run,$*,$*)

# the top's own logic, with the units linked from their netlists
synth-wrc_top_linked:
	$(call syn_run,wrc_top_linked,wrc_top,SYN_TOP_BLACKBOXES="$(SYN_TOP_UNITS)")

synth-top: synth-wrc_top
	python3 syn/report.py $(SYN_WORK) wrc_top >$(SYN_WORK)/summary_top.txt \
		|| { cat $(SYN_WORK)/summary_top.txt; exit 1; }
	@cat $(SYN_WORK)/summary_top.txt

synth-wrc_top:
	$(call syn_run,wrc_top,wrc_top)

# timing again on the netlist of an earlier run
SYN_RUN_TOPS := $(foreach unit,$(SYN_UNITS),$(unit)=$(unit)) wrc_top_linked=wrc_top wrc_top=wrc_top
.PHONY: $(addprefix synth-timing-,$(SYN_UNITS) wrc_top_linked wrc_top)
$(addprefix synth-timing-,$(SYN_UNITS) wrc_top_linked wrc_top): synth-timing-%:
	$(call syn_timing,$*,$(patsubst $*=%,%,$(filter $*=%,$(SYN_RUN_TOPS))))
