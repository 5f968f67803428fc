# replay path: decoder model, replay model and top-level replay tests

# read by sample_path.mk, which is included after this fragment, into the shared top-level binary
RP_MODEL_SRC := dv/model/detector_model.c dv/model/sova_model.c dv/model/replay_model.c dv/model/dpi_replay.c
RP_TB_SRC    := dv/tb/tb_llr_order.sv dv/tb/tb_ldpc.sv

TESTS += replay_model
.PHONY: test-replay_model

# slot rules and replay packets of the model against directed cases
test-replay_model:
	@mkdir -p $(BUILD)/rp
	gcc -O2 -Wall -Wextra -std=gnu11 -Idv/model -o $(BUILD)/rp/replay_model_test dv/model/replay_model_test.c \
		dv/model/replay_model.c dv/model/detector_model.c dv/model/sova_model.c -lm
	$(BUILD)/rp/replay_model_test

# top-level replay tests on the shared binary; sample_path.mk defines the binary after this
# fragment is read, so the prerequisite names its path
RP_TOP_BIN = $(BUILD)/sp/top/tb_top

# $(1) test, $(2) case file, $(3) seed, $(4) more plusargs
define rp_top_test
.PHONY: test-$(1)
test-$(1): $(BUILD)/sp/top/tb_top
	$$(RP_TOP_BIN) $$(SP_SIM_RUN) +verilator+seed+$(3) +ldpc_seed=$(3) +name=$(1) +case=dv/tests/cases/$(2) $(4)
endef

TESTS += top_replay_basic top_replay_full top_replay_priors top_replay_stall_both top_replay_oldest_slot
TESTS += top_replay_reserve top_replay_duplicate_tag top_replay_unknown_tag top_replay_length
TESTS += top_replay_back_to_back top_replay_early top_replay_gate_drop top_replay_head_word
TESTS += top_replay_snapshot top_replay_reset top_replay_reset_output top_replay_time top_replay_rule_broken
TESTS += top_replay_reset_one_cycle

$(eval $(call rp_top_test,top_replay_basic,replay_basic.case,41,+test=stream +rstall=20))
$(eval $(call rp_top_test,top_replay_full,replay_full.case,42,+test=stream +rstall=10))
$(eval $(call rp_top_test,top_replay_priors,replay_priors.case,43,+test=stream +rstall=5 +mark_margin=1))
$(eval $(call rp_top_test,top_replay_stall_both,replay_stall_both.case,44,+test=stream +stall=1 +stall_burst=40 +rstall=30 +rstall_burst=300))
$(eval $(call rp_top_test,top_replay_oldest_slot,replay_oldest_slot.case,45,+test=stream))
$(eval $(call rp_top_test,top_replay_reserve,replay_reserve.case,46,+test=stream))
$(eval $(call rp_top_test,top_replay_duplicate_tag,replay_duplicate_tag.case,47,+test=stream))
$(eval $(call rp_top_test,top_replay_unknown_tag,replay_unknown_tag.case,48,+test=stream))
$(eval $(call rp_top_test,top_replay_length,replay_length.case,49,+test=stream))
$(eval $(call rp_top_test,top_replay_back_to_back,replay_back_to_back.case,50,+test=stream +rstall=0))
$(eval $(call rp_top_test,top_replay_early,replay_early.case,51,+test=stream))
$(eval $(call rp_top_test,top_replay_gate_drop,replay_gate_drop.case,52,+test=stream))
$(eval $(call rp_top_test,top_replay_head_word,replay_head_word.case,53,+test=stream))
$(eval $(call rp_top_test,top_replay_snapshot,replay_snapshot.case,54,+test=stream))
$(eval $(call rp_top_test,top_replay_reset,replay_reset.case,55,+test=reset +reset_at=3000 +reset_cycles=4))
$(eval $(call rp_top_test,top_replay_reset_output,replay_reset_output.case,56,+test=reset +reset_at=3000 +reset_cycles=7 +rstall=60))
$(eval $(call rp_top_test,top_replay_reset_one_cycle,replay_reset.case,72,+test=reset +reset_at=3000 +reset_cycles=1))
$(eval $(call rp_top_test,top_replay_time,replay_time.case,57,+test=stream +stall=0 +rstall=0))
$(eval $(call rp_top_test,top_replay_rule_broken,replay_rule_broken.case,59,+test=stream))

# a re-read that supersedes a reserved slot, the packet's first beat timed against its SOS word on fr_
TESTS += top_replay_supersede_early2 top_replay_supersede_early1 top_replay_supersede_same
TESTS += top_replay_supersede_late1 top_replay_retry_overflow

$(eval $(call rp_top_test,top_replay_supersede_early2,replay_supersede_early2.case,60,+test=stream))
$(eval $(call rp_top_test,top_replay_supersede_early1,replay_supersede_early1.case,61,+test=stream))
$(eval $(call rp_top_test,top_replay_supersede_same,replay_supersede_same.case,62,+test=stream))
$(eval $(call rp_top_test,top_replay_supersede_late1,replay_supersede_late1.case,63,+test=stream))

# a retry whose first read's line packet overflows after the retry took its slot
$(eval $(call rp_top_test,top_replay_retry_overflow,replay_retry_overflow.case,64,+test=stream +stall=0 +llr_overflow=0))

# zone 0 copies swept around the SOS words of aborted sectors, complete sectors replayed
TESTS += top_replay_np_commit

$(eval $(call rp_top_test,top_replay_np_commit,replay_np_commit.case,79,+test=stream))

# a long read replayed from the end of its line packet while fifteen short reads follow
TESTS += top_replay_short_reads top_replay_short_reads_phases

$(eval $(call rp_top_test,top_replay_short_reads,replay_short_reads.case,73,+test=stream +stall=0 +rstall=0))

# the same case from five other channel phases, each with its own noise; every run is reported
RP_PHASE_RUNS := 0.0:74 0.2:75 0.4:76 0.6:77 0.8:78

.PHONY: test-top_replay_short_reads_phases
test-top_replay_short_reads_phases: $(BUILD)/sp/top/tb_top
	@failed=0; for run in $(RP_PHASE_RUNS); do \
	  phase=$${run%%:*}; seed=$${run##*:}; \
	  echo "top_replay_short_reads_phases: channel phase $$phase, seed $$seed"; \
	  $(RP_TOP_BIN) $(SP_SIM_RUN) +verilator+seed+$$seed +ldpc_seed=$$seed \
	    +name=top_replay_short_reads_phase_$$phase +case=dv/tests/cases/replay_short_reads.case \
	    +channel_phase=$$phase +channel_seed=$$seed +test=stream +stall=0 +rstall=0 || failed=$$((failed + 1)); \
	done; \
	if [ $$failed -ne 0 ]; then echo "FAIL top_replay_short_reads_phases: $$failed of $(words $(RP_PHASE_RUNS)) runs"; exit 1; fi; \
	echo "PASS top_replay_short_reads_phases"

# one-iteration replay time in the reference format under continuous reading, outside make test
.PHONY: target-replay
target-replay: $(BUILD)/sp/top/tb_top
	@mkdir -p $(BUILD)/targets
	$(RP_TOP_BIN) $(SP_SIM_RUN) +verilator+seed+58 +ldpc_seed=58 +name=target_replay \
		+case=dv/tests/cases/replay_target.case +test=stream +stall=0 +rstall=0 | tee $(BUILD)/targets/replay.log
	@grep -q '^PASS target_replay' $(BUILD)/targets/replay.log
	@grep 'one-iteration replay time' $(BUILD)/targets/replay.log

# unit tests of the sample buffer and the extrinsic input
RP_UNIT_BUILD := $(BUILD)/replay
RP_UNIT_F     := -F $(RTL_DIR)/ram.f -F $(RTL_DIR)/macros.f -F $(RTL_DIR)/sample_buffer.f \
	-F $(RTL_DIR)/sample_buffer_sim.f $(RTL_DIR)/wrc_ext_in.v

TESTS += unit_sample_buffer unit_ext_in

# $(1) test, $(2) top module, $(3) seeds
define rp_unit_test
.PHONY: test-$(1)
test-$(1):
	@mkdir -p $(RP_UNIT_BUILD)/$(1)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME -Wno-IMPLICITSTATIC --top-module $(2) \
		$(RP_UNIT_F) dv/replay/$(2).sv --Mdir $(RP_UNIT_BUILD)/$(1) -o $(2) \
		>$(RP_UNIT_BUILD)/$(1).build.log 2>&1 || { tail -n 30 $(RP_UNIT_BUILD)/$(1).build.log; echo "FAIL $(1): build"; exit 1; }
	@rm -f $(RP_UNIT_BUILD)/$(1)/run.log
	@for seed in $(3); do \
	  $(RP_UNIT_BUILD)/$(1)/$(2) +verilator+seed+$$$$seed +verilator+rand+reset+2 +seed=$$$$seed \
	    | tee -a $(RP_UNIT_BUILD)/$(1)/run.log; \
	done
	@test $$$$(grep -c '^PASS $(2)' $(RP_UNIT_BUILD)/$(1)/run.log) -eq $$(words $(3))
endef

$(eval $(call rp_unit_test,unit_sample_buffer,tb_sample_buffer,21 22 23))
$(eval $(call rp_unit_test,unit_ext_in,tb_ext_in,31 32 33))
