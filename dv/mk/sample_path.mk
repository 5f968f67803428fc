# channel, afe and sample-path models, unit harnesses and top-level testbench

SP_BUILD  := $(BUILD)/sp
SP_CC     := gcc
SP_CFLAGS := -O2 -Wall -Wextra -std=gnu11 -Idv/model -fPIC
SP_MODEL_SRC := dv/model/channel.c dv/model/afe.c dv/model/sample_path_fe.c \
	dv/model/sample_path_al.c dv/model/sample_path_eq.c dv/model/sample_path_fr.c dv/model/sample_path_tr.c dv/model/sample_path_regs.c dv/model/sample_path.c \
	dv/model/sample_path_ta.c dv/model/noise_stats.c dv/model/detector_model.c dv/model/sova_model.c dv/model/noise_double.c
SP_DPI_SRC := dv/model/dpi_unit.c dv/model/dpi_channel.c dv/model/dpi_top.c dv/model/dpi_noise.c \
	$(filter-out $(SP_MODEL_SRC),$(RP_MODEL_SRC))
SP_LIB    := $(SP_BUILD)/libsp_model.a
SP_SIM_RUN := +verilator+rand+reset+2

TESTS += channel_model sample_path_model unit_frontend unit_timing unit_aligner unit_equalizer unit_framer
TESTS += top_offset_minus top_offset_zero top_offset_plus top_sync_threshold top_gate_drop
TESTS += top_idle_flush top_reset top_boundary_five top_boundary_three top_registers top_zone_race
TESTS += top_wb_discard top_random_mix top_impairments
TESTS += top_reset_one_cycle top_reset_apb top_reset_full top_reset_ns_records

.PHONY: test-channel_model test-sample_path_model test-unit_frontend test-unit_timing test-unit_aligner test-unit_equalizer test-unit_framer sp-lib

# the model is plain c, so it is built by gcc and linked into each simulation
$(SP_LIB): $(SP_MODEL_SRC) $(SP_DPI_SRC) $(wildcard dv/model/*.h) dv/mk/sample_path.mk
	@mkdir -p $(SP_BUILD)/obj
	@set -e; for src in $(SP_MODEL_SRC) $(SP_DPI_SRC); do \
	  $(SP_CC) $(SP_CFLAGS) -c $$src -o $(SP_BUILD)/obj/$$(basename $$src .c).o; \
	done
	@rm -f $@
	ar rcs $@ $(SP_BUILD)/obj/*.o

sp-lib: $(SP_LIB)

test-channel_model:
	@mkdir -p $(SP_BUILD)
	$(SP_CC) $(SP_CFLAGS) -o $(SP_BUILD)/channel_check dv/tb/channel_check.c \
		dv/model/channel.c dv/model/afe.c -lm
	$(SP_BUILD)/channel_check

test-sample_path_model:
	@mkdir -p $(SP_BUILD)
	$(SP_CC) $(SP_CFLAGS) -o $(SP_BUILD)/sample_path_check dv/tb/sample_path_check.c $(SP_MODEL_SRC) -lm
	$(SP_BUILD)/sample_path_check

# unit harness: $(1) test, $(2) top module, $(3) unit file list stem, $(4) seed, $(5) cycles, $(6) more plusargs
define sp_unit_test
test-$(1): $(SP_LIB)
	@test -f $(RTL_DIR)/$(3).f || { echo "FAIL $(1): $(RTL_DIR)/$(3).f is missing"; exit 1; }
	@test -f $(RTL_DIR)/$(3)_sim.f || { echo "FAIL $(1): $(RTL_DIR)/$(3)_sim.f is missing"; exit 1; }
	@rm -f $(SP_BUILD)/$(1)/$(2)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module $(2) -F $(RTL_DIR)/$(3).f -F $(RTL_DIR)/$(3)_sim.f \
		dv/tb/$(2).sv $(abspath $(SP_LIB)) -LDFLAGS -lm --Mdir $(SP_BUILD)/$(1) -o $(2) >$(SP_BUILD)/$(1).build.log 2>&1 \
		|| { tail -n 30 $(SP_BUILD)/$(1).build.log; echo "FAIL $(1): build"; exit 1; }
	$(SP_BUILD)/$(1)/$(2) $(SP_SIM_RUN) +verilator+seed+$(4) +seed=$(4) +cycles=$(5) $(6)
endef

$(eval $(call sp_unit_test,unit_equalizer,tb_unit_eq,equalizer,11,200000))
$(eval $(call sp_unit_test,unit_frontend,tb_unit_fe,frontend,12,200000))
$(eval $(call sp_unit_test,unit_aligner,tb_unit_al,aligner,13,300000))
$(eval $(call sp_unit_test,unit_framer,tb_unit_fr,framer,14,300000))
$(eval $(call sp_unit_test,unit_timing,tb_unit_tr,timing,15,200000))

# top level: one simulation binary, one case file per test
SP_TOP_BIN := $(SP_BUILD)/top/tb_top
SP_TB_SRC  := dv/tb/tb_axis_checker.sv dv/tb/tb_apb_checker.sv dv/tb/tb_axis_sink.sv $(RP_TB_SRC) dv/tb/tb_top.sv

$(SP_TOP_BIN): $(SP_LIB) $(SP_TB_SRC) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh $(RTL_DIR)/*.f $(RTL_DIR)/checkers/*.sv $(RTL_DIR)/macros/*.v)
	@test -f $(RTL_F) || { echo "FAIL: $(RTL_F) is missing"; exit 1; }
	@test -f $(SIM_F) || { echo "FAIL: $(SIM_F) is missing"; exit 1; }
	@mkdir -p $(SP_BUILD)/top
	@rm -f $@
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module tb_top -F $(RTL_F) -F $(SIM_F) $(SP_TB_SRC) \
		$(abspath $(SP_LIB)) -LDFLAGS -lm --Mdir $(SP_BUILD)/top -o tb_top >$(SP_BUILD)/top.build.log 2>&1 \
		|| { tail -n 30 $(SP_BUILD)/top.build.log; echo "FAIL: top-level testbench build"; exit 1; }

# top-level test: $(1) test, $(2) case file, $(3) seed, $(4) more plusargs
define sp_top_test
.PHONY: test-$(1)
test-$(1): $(SP_TOP_BIN)
	$(SP_TOP_BIN) $(SP_SIM_RUN) +verilator+seed+$(3) +name=$(1) +case=dv/tests/cases/$(2) $(4)
endef

$(eval $(call sp_top_test,top_offset_minus,offset_minus.case,21,+test=stream))
$(eval $(call sp_top_test,top_offset_zero,offset_zero.case,22,+test=stream))
$(eval $(call sp_top_test,top_offset_plus,offset_plus.case,23,+test=stream))
$(eval $(call sp_top_test,top_sync_threshold,sync_threshold.case,24,+test=stream))
$(eval $(call sp_top_test,top_gate_drop,gate_drop.case,25,+test=stream))
$(eval $(call sp_top_test,top_idle_flush,idle_flush.case,26,+test=stream +stall=0))
$(eval $(call sp_top_test,top_reset,reset.case,27,+test=reset +reset_at=4000 +reset_cycles=5))
$(eval $(call sp_top_test,top_boundary_five,boundary_five.case,28,+test=stream +end_count=5))
$(eval $(call sp_top_test,top_registers,registers.case,29,+test=registers))
$(eval $(call sp_top_test,top_zone_race,zone_race.case,30,+test=stream))
$(eval $(call sp_top_test,top_wb_discard,wb_discard.case,31,+test=stream))
$(eval $(call sp_top_test,top_boundary_three,boundary_three.case,32,+test=stream +end_count=3))
$(eval $(call sp_top_test,top_random_mix,random_mix.case,33,+test=stream +mark_margin=1))
$(eval $(call sp_top_test,top_impairments,impairments.case,34,+test=stream +mark_margin=1))

# one-cycle resets, a reset with an apb transfer open and one with the line fifo full
$(eval $(call sp_top_test,top_reset_one_cycle,reset.case,35,+test=reset +reset_at=4000 +reset_cycles=1))
$(eval $(call sp_top_test,top_reset_apb,reset.case,36,+test=reset +reset_at=4000 +reset_cycles=2 +reset_apb=1))
$(eval $(call sp_top_test,top_reset_full,reset.case,37,+test=reset +reset_at=4000 +reset_cycles=3 +reset_full=1200))
$(eval $(call sp_top_test,top_reset_ns_records,reset_noise_records.case,38,+test=reset +reset_at=1500 +reset_cycles=1 +reset_zone=1 +llr_model=1 +asperities=0))
