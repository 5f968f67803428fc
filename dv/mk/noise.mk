# unit tests of the noise statistics and of the front end's asperity detector
NOISE_UNIT_BUILD := $(BUILD)/noise_unit

TESTS += noise_unit_stats noise_unit_ta

.PHONY: test-noise_unit_stats test-noise_unit_ta

test-noise_unit_stats:
	@mkdir -p $(NOISE_UNIT_BUILD)/stats
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME --top-module tb_noise_stats -F $(RTL_DIR)/ram.f \
		-F $(RTL_DIR)/macros.f -F $(RTL_DIR)/noise.f -F $(RTL_DIR)/noise_sim.f -F $(RTL_DIR)/sample_buffer.f \
		$(RTL_DIR)/checkers/wrc_sample_buffer_checker.sv $(RTL_DIR)/checkers/wrc_ram_checker.sv \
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

# noise statistics and thermal-asperity detection at the top level; the shared top-level
# binary and its rule come from sample_path.mk, which is read after this file, so the
# prerequisite is expanded a second time

.SECONDEXPANSION:

TESTS += noise_model top_ns_converge top_ns_status top_ns_freeze top_ns_discard
TESTS += top_ta_mid_sector top_ta_preamble top_ta_sync_mark

.PHONY: test-noise_model

# the models alone: constant tables, the double-precision estimate on a known predictor,
# and the bit-exact statistics settling next to it on synthetic sectors
test-noise_model:
	@mkdir -p $(BUILD)/noise
	$(CC) -O2 -Wall -Wextra -std=gnu11 -Idv/model -o $(BUILD)/noise/noise_model_check dv/tb/noise_model_check.c \
		dv/model/noise_stats.c dv/model/noise_double.c -lm
	$(BUILD)/noise/noise_model_check

# $(1) test, $(2) case file, $(3) seed, $(4) more plusargs
define noise_top_test
.PHONY: test-$(1)
test-$(1): $$$$(SP_TOP_BIN)
	$$(SP_TOP_BIN) $$(SP_SIM_RUN) +verilator+seed+$(3) +name=$(1) +case=dv/tests/cases/$(2) +test=stream +llr_model=1 $(4)
endef

$(eval $(call noise_top_test,top_ns_converge,noise_converge.case,41,+converge_zone=1 +converge_after=19 +asperities=0 +stall=0))
$(eval $(call noise_top_test,top_ns_status,noise_status.case,42,+asperities=0))
$(eval $(call noise_top_test,top_ns_freeze,noise_freeze.case,43,+asperities=0))
$(eval $(call noise_top_test,top_ns_discard,noise_discard.case,44,+asperities=0))
$(eval $(call noise_top_test,top_ta_mid_sector,ta_mid_sector.case,45,+asperities=1 +unfreeze_within=200))
$(eval $(call noise_top_test,top_ta_preamble,ta_preamble.case,46,+asperities=1))
$(eval $(call noise_top_test,top_ta_sync_mark,ta_sync_mark.case,47,+asperities=1 +expect_none=112))

# the statistics next to replays, which share the sample buffer's port with their read-back, and
# record withholding; the decoder model drives the extrinsic stream where a case has replay lines
TESTS += top_ns_replay top_ns_slot_lock top_ns_slot_taken top_ns_replay_discard top_ns_replay_freeze
TESTS += top_ns_withhold

$(eval $(call noise_top_test,top_ns_replay,noise_replay.case,61,+ldpc_seed=61 +asperities=0 +stall=5 +stall_burst=40 +rstall=10 +rstall_burst=100))
$(eval $(call noise_top_test,top_ns_slot_lock,noise_slot_lock.case,62,+ldpc_seed=62 +asperities=0 +rstall=10))
$(eval $(call noise_top_test,top_ns_slot_taken,noise_slot_taken.case,63,+ldpc_seed=63 +asperities=0 +min_lost=2))
$(eval $(call noise_top_test,top_ns_replay_discard,noise_replay_discard.case,64,+ldpc_seed=64 +asperities=1 +stall=5 +rstall=30 +rstall_burst=200))
$(eval $(call noise_top_test,top_ns_replay_freeze,noise_replay_freeze.case,65,+ldpc_seed=65 +asperities=0 +stall=5 +rstall=30 +rstall_burst=200))
$(eval $(call noise_top_test,top_ns_withhold,noise_withhold.case,66,+asperities=0 +min_withheld=2))

# gear shifting after a rewrite of a zone's noise registers and after reset, withheld records in
# status, count and interrupt, and the zone's snr estimate restarted by a rewrite
TESTS += top_ns_gear top_ns_gear_reset top_ns_withheld_status top_ns_epoch

$(eval $(call noise_top_test,top_ns_gear,noise_gear.case,68,+asperities=0 +min_coarse=4 +min_fine=4 +min_regear=1))
$(eval $(call noise_top_test,top_ns_withheld_status,noise_withheld_status.case,70,+asperities=0 +min_withheld=2))
$(eval $(call noise_top_test,top_ns_epoch,noise_epoch.case,71,+asperities=0 +min_fresh=1))

.PHONY: test-top_ns_gear_reset
test-top_ns_gear_reset: $$(SP_TOP_BIN)
	$(SP_TOP_BIN) $(SP_SIM_RUN) +verilator+seed+69 +name=top_ns_gear_reset +case=dv/tests/cases/noise_gear_reset.case \
		+test=reset +reset_at=2600 +reset_cycles=5 +llr_model=1 +asperities=0 +min_coarse=2 +min_fine=2 +min_regear=1

# a reset in the middle of the read-back and of a replay, with the reset test's own checks
TESTS += top_ns_replay_reset

.PHONY: test-top_ns_replay_reset
test-top_ns_replay_reset: $$(SP_TOP_BIN)
	$(SP_TOP_BIN) $(SP_SIM_RUN) +verilator+seed+67 +ldpc_seed=67 +name=top_ns_replay_reset \
		+case=dv/tests/cases/noise_replay_reset.case +test=reset +reset_at=2300 +reset_cycles=5 +llr_model=1 \
		+asperities=0

# a noise record that comes back after a later sector has taken its seq, with that sector complete
# and aborted, and a complete sector whose slot is taken by a sector that aborts just after codeword
# bit 0 while replays hold the other two slots
TESTS += top_ns_seq_reuse top_ns_seq_reuse_abort top_ns_slot_taken_abort

$(eval $(call noise_top_test,top_ns_seq_reuse,noise_seq_reuse.case,72,+asperities=0))
$(eval $(call noise_top_test,top_ns_seq_reuse_abort,noise_seq_reuse_abort.case,73,+asperities=0))
$(eval $(call noise_top_test,top_ns_slot_taken_abort,noise_slot_taken_abort.case,74,+ldpc_seed=74 +asperities=0 +min_lost=1))

# the double-precision model and the target harness take the noise estimate too
DET_DOUBLE_C += dv/model/noise_double.c
DET_TOP_C += dv/model/noise_double.c

# measurements outside make test
.PHONY: target-ns-ber target-ta-ber target-ns-converge-far target-ta-threshold

# convergence from predictors far from where they settle, 46 sectors of 36,864 bits
target-ns-converge-far: $$(SP_TOP_BIN)
	$(SP_TOP_BIN) $(SP_SIM_RUN) +verilator+seed+48 +name=ns_converge_far +case=dv/tests/cases/noise_converge_far.case \
		+test=stream +llr_model=1 +converge_zone=1 +converge_after=39 +asperities=0 +stall=0

target-ns-ber: det-top det-double
	BUILD=$(BUILD) bash dv/targets/noise_targets.sh ber

target-ta-ber: det-top det-double
	BUILD=$(BUILD) bash dv/targets/noise_targets.sh asperity

# detection of asperities of each amplitude at the reset threshold, and the largest baseline of data,
# on the bit-exact sample-path model over the reference channel
TA_AMPLITUDES ?= $(shell awk 'BEGIN { for (a = 100; a <= 260; a += 5) printf " %.2f %.2f", a / 100, -a / 100 }')
TA_SWEEP_C := dv/targets/ta_sweep.c dv/model/channel.c dv/model/afe.c dv/model/sample_path_fe.c \
	dv/model/sample_path_al.c dv/model/sample_path_eq.c dv/model/sample_path_fr.c dv/model/sample_path_tr.c \
	dv/model/sample_path_regs.c dv/model/sample_path.c dv/model/sample_path_ta.c dv/model/double_chain.c \
	dv/model/double_design.c dv/model/double_sova.c dv/model/metrics.c dv/model/noise_double.c

target-ta-threshold:
	@mkdir -p $(BUILD)/noise
	$(CC) -O2 -Wall -Wextra -std=gnu11 -Idv/model -o $(BUILD)/noise/ta_sweep $(TA_SWEEP_C) -lm
	$(BUILD)/noise/ta_sweep $(TA_AMPLITUDES) | tee $(BUILD)/noise/ta_threshold.log; exit $${PIPESTATUS[0]}
