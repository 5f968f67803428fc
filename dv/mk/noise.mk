# unit tests of the noise statistics and of the front end's asperity detector
NOISE_UNIT_BUILD := $(BUILD)/noise_unit

TESTS += noise_unit_stats noise_unit_ta

.PHONY: test-noise_unit_stats test-noise_unit_ta

test-noise_unit_stats:
	@mkdir -p $(NOISE_UNIT_BUILD)/stats
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME --top-module tb_noise_stats -F $(RTL_DIR)/ram.f \
		-F $(RTL_DIR)/macros.f -F $(RTL_DIR)/noise.f -F $(RTL_DIR)/noise_sim.f $(RTL_DIR)/checkers/wrc_ram_checker.sv \
		dv/noise/tb_noise_stats.sv --Mdir $(NOISE_UNIT_BUILD)/stats -o tb_noise_stats >$(NOISE_UNIT_BUILD)/stats.build.log 2>&1 \
		|| { tail -n 30 $(NOISE_UNIT_BUILD)/stats.build.log; echo "FAIL noise_unit_stats: build"; exit 1; }
	$(NOISE_UNIT_BUILD)/stats/tb_noise_stats +verilator+seed+31 +verilator+rand+reset+2 +seed=31 \
		| tee $(NOISE_UNIT_BUILD)/stats.log
	@grep -q '^PASS tb_noise_stats' $(NOISE_UNIT_BUILD)/stats.log

test-noise_unit_ta:
	@mkdir -p $(NOISE_UNIT_BUILD)/ta
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME --top-module tb_ta -F $(RTL_DIR)/frontend.f \
		-F $(RTL_DIR)/frontend_sim.f dv/noise/tb_ta.sv --Mdir $(NOISE_UNIT_BUILD)/ta -o tb_ta \
		>$(NOISE_UNIT_BUILD)/ta.build.log 2>&1 \
		|| { tail -n 30 $(NOISE_UNIT_BUILD)/ta.build.log; echo "FAIL noise_unit_ta: build"; exit 1; }
	$(NOISE_UNIT_BUILD)/ta/tb_ta +verilator+seed+32 +verilator+rand+reset+2 +seed=32 | tee $(NOISE_UNIT_BUILD)/ta.log
	@grep -q '^PASS tb_ta' $(NOISE_UNIT_BUILD)/ta.log

# noise statistics and thermal-asperity detection: models and top-level tests

TESTS += noise_model

.PHONY: test-noise_model

# the models alone: constant tables, the double-precision estimate on a known predictor,
# and the bit-exact statistics settling next to it on synthetic sectors
test-noise_model:
	@mkdir -p $(BUILD)/noise
	$(CC) -O2 -Wall -Wextra -std=gnu11 -Idv/model -o $(BUILD)/noise/noise_model_check dv/tb/noise_model_check.c \
		dv/model/noise_stats.c dv/model/noise_double.c -lm
	$(BUILD)/noise/noise_model_check
