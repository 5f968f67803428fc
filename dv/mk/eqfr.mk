# equalizer and framer unit smoke tests

EQFR_BUILD := $(BUILD)/eqfr

TESTS += eqfr_equalizer

.PHONY: test-eqfr_equalizer

test-eqfr_equalizer:
	@mkdir -p $(EQFR_BUILD)/equalizer
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME --top-module tb_equalizer \
		-F $(RTL_DIR)/equalizer.f -F $(RTL_DIR)/equalizer_sim.f dv/eqfr/tb_equalizer.sv \
		--Mdir $(EQFR_BUILD)/equalizer -o tb_equalizer
	$(EQFR_BUILD)/equalizer/tb_equalizer +verilator+seed+11 +verilator+rand+reset+2 | tee $(EQFR_BUILD)/equalizer/run.log
	@grep -q '^PASS tb_equalizer' $(EQFR_BUILD)/equalizer/run.log

TESTS += eqfr_framer

.PHONY: test-eqfr_framer

test-eqfr_framer:
	@mkdir -p $(EQFR_BUILD)/framer
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME --top-module tb_framer \
		-F $(RTL_DIR)/framer.f -F $(RTL_DIR)/framer_sim.f dv/eqfr/tb_framer.sv \
		--Mdir $(EQFR_BUILD)/framer -o tb_framer
	$(EQFR_BUILD)/framer/tb_framer +verilator+seed+13 +verilator+rand+reset+2 | tee $(EQFR_BUILD)/framer/run.log
	@grep -q '^PASS tb_framer' $(EQFR_BUILD)/framer/run.log
