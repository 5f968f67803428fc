# table pool tests on the shared top-level binary, which sample_path.mk builds

TESTS += top_pool_pinned_set
.PHONY: test-top_pool_pinned_set

# a drained sector's set is kept for its replay while a later sector in another zone starts
test-top_pool_pinned_set: $(BUILD)/sp/top/tb_top
	$(BUILD)/sp/top/tb_top $(SP_SIM_RUN) +verilator+seed+60 +ldpc_seed=60 +name=top_pool_pinned_set \
		+case=dv/tests/cases/pool_pinned_set.case +test=stream
