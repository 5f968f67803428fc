# four-state run of the top level from x in icarus with the checkers' $isunknown assertions,
# rewritten onto hierarchical names because icarus takes neither bind nor concurrent assertions

XCHECK_CHK_BUILD := $(BUILD)/xcheck_checkers
XCHECK_CHK_RUN   := $(XCHECK_CHK_BUILD)/run.log
SLANG_HIER       ?= slang-hier

TESTS += xcheck_checkers

.PHONY: test-xcheck_checkers

$(XCHECK_CHK_RUN): dv/xcheck/tb_xcheck.v dv/xcheck/flatten.sh dv/xcheck/isunknown.py \
		$(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh $(RTL_DIR)/*.f $(RTL_DIR)/macros/*.v $(RTL_DIR)/checkers/*.sv)
	@mkdir -p $(XCHECK_CHK_BUILD)
	@rm -f $@
	$(SLANG_HIER) -I$(RTL_DIR) -F $(RTL_F) -F $(RTL_DIR)/macros.f --top $(TOP) >$(XCHECK_CHK_BUILD)/hierarchy.txt
	python3 dv/xcheck/isunknown.py tb_xcheck dut $(XCHECK_CHK_BUILD)/hierarchy.txt \
		$(RTL_DIR)/checkers/*.sv >$(XCHECK_CHK_BUILD)/xcheck_isunknown.v
	bash dv/xcheck/flatten.sh $(RTL_F) $(RTL_DIR)/macros.f >$(XCHECK_CHK_BUILD)/files.txt
	$(IVERILOG) -g2012 -I$(RTL_DIR) -s tb_xcheck -s xcheck_isunknown -o $(XCHECK_CHK_BUILD)/tb.vvp \
		-c $(XCHECK_CHK_BUILD)/files.txt dv/xcheck/tb_xcheck.v $(XCHECK_CHK_BUILD)/xcheck_isunknown.v
	$(VVP) -n $(XCHECK_CHK_BUILD)/tb.vvp >$@.tmp
	@grep -q '^[A-Z]* isunknown:' $@.tmp || { cat $@.tmp; echo "FAIL xcheck_checkers: the run ended early"; exit 1; }
	@mv $@.tmp $@

# every $isunknown assertion of a bound checker, on every instance, in the cycles its reset is high
test-xcheck_checkers: $(XCHECK_CHK_RUN)
	@grep -E '^(FAIL|NOT TAKEN|PASS|CHECK)' $(XCHECK_CHK_RUN) | grep -v ' active [1-9]' || true
	@grep -c '^CHECK.* active [1-9]' $(XCHECK_CHK_RUN) | sed 's/$$/ instance checks active in at least one cycle/'
	@grep '^[A-Z]* isunknown:' $(XCHECK_CHK_RUN)
	@grep -q '^PASS isunknown:' $(XCHECK_CHK_RUN)
