# Watershed-RDC build and test entry points

SHELL       := /bin/bash
BUILD       ?= build
TOP         ?= wrc_top
RTL_F       := rtl/wrc_top.f
SIM_F       := rtl/wrc_sim.f
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

VERILATOR_SIM_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
	-Irtl -j $(JOBS) --build-jobs $(JOBS)

TESTS :=

.PHONY: all lint lint-verilator lint-slang elab test targets synth model clean

all: lint elab test

include $(sort $(wildcard dv/mk/*.mk))

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl -F $(RTL_F) -F $(SIM_F) --top-module $(TOP) rtl/wrc_waivers.vlt

lint-slang:
	$(SLANG) -Irtl -F $(RTL_F) -F $(SIM_F) --top $(TOP) -Weverything -Wno-unused-def

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

test:
	@mkdir -p $(BUILD)/results
	@bash dv/scripts/run_tests.sh $(TESTS)

clean:
	rm -rf $(BUILD)
