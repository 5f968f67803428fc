# four-state run of the top level from x in icarus, every output port checked

XCHECK_BUILD := $(BUILD)/xcheck
XCHECK_RUN   := $(XCHECK_BUILD)/run.log
IVERILOG     ?= iverilog
VVP          ?= vvp

TESTS += xcheck xcheck_control

.PHONY: test-xcheck test-xcheck_control

# one run serves both tests; it fails only when the simulation does not reach its verdicts
$(XCHECK_RUN): dv/xcheck/tb_xcheck.v dv/xcheck/flatten.sh $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh $(RTL_DIR)/*.f $(RTL_DIR)/macros/*.v)
	@mkdir -p $(XCHECK_BUILD)
	@rm -f $@
	bash dv/xcheck/flatten.sh $(RTL_F) $(RTL_DIR)/macros.f >$(XCHECK_BUILD)/files.txt
	$(IVERILOG) -g2005 -I$(RTL_DIR) -s tb_xcheck -o $(XCHECK_BUILD)/tb_xcheck.vvp \
		-c $(XCHECK_BUILD)/files.txt dv/xcheck/tb_xcheck.v
	$(VVP) -n $(XCHECK_BUILD)/tb_xcheck.vvp >$@.tmp
	@grep -q '^[A-Z]* tb_xcheck data:' $@.tmp || { cat $@.tmp; echo "FAIL xcheck: the run ended early"; exit 1; }
	@mv $@.tmp $@

# every output port, the llr payload fields in the cycles in which their tvalid is high
test-xcheck: $(XCHECK_RUN)
	@cat $(XCHECK_RUN)
	@grep -q '^PASS tb_xcheck control' $(XCHECK_RUN)
	@grep -q '^PASS tb_xcheck data' $(XCHECK_RUN)

# the control outputs that the requirements name: afe codes, valid, ready, pready, pslverr and irq
test-xcheck_control: $(XCHECK_RUN)
	@cat $(XCHECK_RUN)
	@grep -q '^PASS tb_xcheck control' $(XCHECK_RUN)
