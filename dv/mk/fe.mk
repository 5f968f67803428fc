# front end and aligner unit smoke tests

FE_BUILD := $(BUILD)/fe

TESTS += fe_aligner_smoke

.PHONY: test-fe_aligner_smoke

test-fe_aligner_smoke:
	@mkdir -p $(FE_BUILD)
	@test -f $(RTL_DIR)/aligner.f && test -f $(RTL_DIR)/aligner_sim.f || { echo "FAIL fe_aligner_smoke: file list missing"; exit 1; }
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module tb_aligner -F $(RTL_DIR)/aligner.f -F $(RTL_DIR)/aligner_sim.f \
		dv/fe/tb_aligner.sv --Mdir $(FE_BUILD)/aligner_smoke -o tb_aligner >$(FE_BUILD)/aligner_smoke.build.log 2>&1 \
		|| { tail -n 30 $(FE_BUILD)/aligner_smoke.build.log; echo "FAIL fe_aligner_smoke: build"; exit 1; }
	$(FE_BUILD)/aligner_smoke/tb_aligner +verilator+rand+reset+2 +verilator+seed+21 +seed=21 +cycles=200000
