# the netlists of make synth, linked at the top, in icarus with the asap7 cell models, outside ci.
# the four-state testbench of test-xcheck starts the netlist from x and checks every output port.
GATE_BUILD        := $(BUILD)/gate
GATE_CELL_DIR     := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS        := $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_NETLISTS      = $(foreach run,wrc_top_linked $(SYN_UNITS),$(call SYN_NETLIST,$(run)))
GATE_MEMORY_LIMIT ?= 18000000

.PHONY: gate

gate:
	@mkdir -p $(GATE_BUILD)
	@for netlist in $(GATE_NETLISTS); do \
		test -f $$netlist || { echo "FAIL gate: $$netlist is missing, make synth makes it"; exit 1; }; done
	python3 syn/gate_netlist.py $(GATE_NETLISTS) >$(GATE_BUILD)/wrc_top_netlist.v
	ulimit -v $(GATE_MEMORY_LIMIT); $(IVERILOG) -g2005 -s tb_xcheck -o $(GATE_BUILD)/tb_xcheck.vvp \
		$(GATE_CELLS) $(wildcard $(RTL_DIR)/macros/*.v) $(GATE_BUILD)/wrc_top_netlist.v \
		dv/xcheck/tb_xcheck.v 2>$(GATE_BUILD)/compile.log || { tail -n 30 $(GATE_BUILD)/compile.log; exit 1; }
	ulimit -v $(GATE_MEMORY_LIMIT); $(VVP) -n $(GATE_BUILD)/tb_xcheck.vvp >$(GATE_BUILD)/run.log
	@cat $(GATE_BUILD)/run.log
	@grep -q '^PASS tb_xcheck control' $(GATE_BUILD)/run.log
	@grep -q '^PASS tb_xcheck data' $(GATE_BUILD)/run.log
