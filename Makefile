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
export TMPDIR := /tmp

VERILATOR_SIM_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
	-I$(RTL_DIR) -j $(JOBS) --build-jobs $(JOBS)

TESTS :=

.PHONY: all lint lint-verilator lint-slang elab test mutants clean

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
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

test:
	@mkdir -p $(BUILD)/results
	@bash dv/scripts/run_tests.sh $(TESTS)

clean:
	rm -rf $(BUILD)

mutants:
	@bash dv/mutants/run.sh
