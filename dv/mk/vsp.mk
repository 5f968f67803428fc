# channel, afe and sample-path models, unit harnesses and top-level testbench

VSP_BUILD  := $(BUILD)/vsp
VSP_CC     := gcc
VSP_CFLAGS := -O2 -Wall -Wextra -std=gnu11 -Idv/model -fPIC
VSP_MODEL_SRC := dv/model/channel.c dv/model/afe.c dv/model/sample_path_fe.c \
	dv/model/sample_path_al.c dv/model/sample_path_eq.c dv/model/sample_path_fr.c dv/model/sample_path_tr.c dv/model/sample_path_regs.c dv/model/sample_path.c
VSP_DPI_SRC := dv/model/dpi_unit.c dv/model/dpi_channel.c dv/model/dpi_top.c
VSP_LIB    := $(VSP_BUILD)/libvsp_model.a
VSP_SIM_RUN := +verilator+rand+reset+2

TESTS += channel_model sample_path_model unit_frontend unit_timing unit_aligner unit_equalizer unit_framer
TESTS += top_offset_minus top_offset_zero top_offset_plus top_sync_threshold top_gate_drop
TESTS += top_idle_flush top_reset top_boundary_five top_boundary_three top_registers top_zone_race
TESTS += top_wb_discard top_random_mix top_impairments

.PHONY: test-channel_model test-sample_path_model test-unit_frontend test-unit_timing test-unit_aligner test-unit_equalizer test-unit_framer vsp-lib

# the model is plain c, so it is built by gcc and linked into each simulation
$(VSP_LIB): $(VSP_MODEL_SRC) $(VSP_DPI_SRC) $(wildcard dv/model/*.h) dv/mk/vsp.mk
	@mkdir -p $(VSP_BUILD)/obj
	@set -e; for src in $(VSP_MODEL_SRC) $(VSP_DPI_SRC); do \
	  $(VSP_CC) $(VSP_CFLAGS) -c $$src -o $(VSP_BUILD)/obj/$$(basename $$src .c).o; \
	done
	@rm -f $@
	ar rcs $@ $(VSP_BUILD)/obj/*.o

vsp-lib: $(VSP_LIB)

test-channel_model:
	@mkdir -p $(VSP_BUILD)
	$(VSP_CC) $(VSP_CFLAGS) -o $(VSP_BUILD)/channel_check dv/tb/channel_check.c \
		dv/model/channel.c dv/model/afe.c -lm
	$(VSP_BUILD)/channel_check

test-sample_path_model:
	@mkdir -p $(VSP_BUILD)
	$(VSP_CC) $(VSP_CFLAGS) -o $(VSP_BUILD)/sample_path_check dv/tb/sample_path_check.c $(VSP_MODEL_SRC) -lm
	$(VSP_BUILD)/sample_path_check

# unit harness: $(1) test, $(2) top module, $(3) unit file list stem, $(4) seed, $(5) cycles
define vsp_unit_test
test-$(1): $(VSP_LIB)
	@test -f $(RTL_DIR)/$(3).f || { echo "FAIL $(1): $(RTL_DIR)/$(3).f is missing"; exit 1; }
	@test -f $(RTL_DIR)/$(3)_sim.f || { echo "FAIL $(1): $(RTL_DIR)/$(3)_sim.f is missing"; exit 1; }
	@rm -f $(VSP_BUILD)/$(1)/$(2)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module $(2) -F $(RTL_DIR)/$(3).f -F $(RTL_DIR)/$(3)_sim.f \
		dv/tb/$(2).sv $(abspath $(VSP_LIB)) -LDFLAGS -lm --Mdir $(VSP_BUILD)/$(1) -o $(2) >$(VSP_BUILD)/$(1).build.log 2>&1 \
		|| { tail -n 30 $(VSP_BUILD)/$(1).build.log; echo "FAIL $(1): build"; exit 1; }
	$(VSP_BUILD)/$(1)/$(2) $(VSP_SIM_RUN) +verilator+seed+$(4) +seed=$(4) +cycles=$(5)
endef

$(eval $(call vsp_unit_test,unit_equalizer,tb_unit_eq,equalizer,11,200000))
$(eval $(call vsp_unit_test,unit_frontend,tb_unit_fe,frontend,12,200000))
$(eval $(call vsp_unit_test,unit_aligner,tb_unit_al,aligner,13,300000))
$(eval $(call vsp_unit_test,unit_framer,tb_unit_fr,framer,14,300000))
$(eval $(call vsp_unit_test,unit_timing,tb_unit_tr,timing,15,200000))

# top level: one simulation binary, one case file per test
VSP_TOP_BIN := $(VSP_BUILD)/top/tb_top
VSP_TB_SRC  := dv/tb/tb_axis_checker.sv dv/tb/tb_apb_checker.sv dv/tb/tb_axis_sink.sv dv/tb/tb_top.sv

$(VSP_TOP_BIN): $(VSP_LIB) $(VSP_TB_SRC) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh $(RTL_DIR)/*.f $(RTL_DIR)/checkers/*.sv $(RTL_DIR)/macros/*.v)
	@test -f $(RTL_F) || { echo "FAIL: $(RTL_F) is missing"; exit 1; }
	@test -f $(SIM_F) || { echo "FAIL: $(SIM_F) is missing"; exit 1; }
	@mkdir -p $(VSP_BUILD)/top
	@rm -f $@
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module tb_top -F $(RTL_F) -F $(SIM_F) $(VSP_TB_SRC) \
		$(abspath $(VSP_LIB)) -LDFLAGS -lm --Mdir $(VSP_BUILD)/top -o tb_top >$(VSP_BUILD)/top.build.log 2>&1 \
		|| { tail -n 30 $(VSP_BUILD)/top.build.log; echo "FAIL: top-level testbench build"; exit 1; }

# top-level test: $(1) test, $(2) case file, $(3) seed, $(4) more plusargs
define vsp_top_test
.PHONY: test-$(1)
test-$(1): $(VSP_TOP_BIN)
	$(VSP_TOP_BIN) $(VSP_SIM_RUN) +verilator+seed+$(3) +name=$(1) +case=dv/tests/cases/$(2) $(4)
endef

$(eval $(call vsp_top_test,top_offset_minus,offset_minus.case,21,+test=stream))
$(eval $(call vsp_top_test,top_offset_zero,offset_zero.case,22,+test=stream))
$(eval $(call vsp_top_test,top_offset_plus,offset_plus.case,23,+test=stream))
$(eval $(call vsp_top_test,top_sync_threshold,sync_threshold.case,24,+test=stream))
$(eval $(call vsp_top_test,top_gate_drop,gate_drop.case,25,+test=stream))
$(eval $(call vsp_top_test,top_idle_flush,idle_flush.case,26,+test=stream +stall=0))
$(eval $(call vsp_top_test,top_reset,reset.case,27,+test=reset +reset_at=4000 +reset_cycles=5))
$(eval $(call vsp_top_test,top_boundary_five,boundary_five.case,28,+test=stream +end_count=5))
$(eval $(call vsp_top_test,top_registers,registers.case,29,+test=registers))
$(eval $(call vsp_top_test,top_zone_race,zone_race.case,30,+test=stream))
$(eval $(call vsp_top_test,top_wb_discard,wb_discard.case,31,+test=stream))
$(eval $(call vsp_top_test,top_boundary_three,boundary_three.case,32,+test=stream +end_count=3))
$(eval $(call vsp_top_test,top_random_mix,random_mix.case,33,+test=stream +mark_margin=1))
$(eval $(call vsp_top_test,top_impairments,impairments.case,34,+test=stream +mark_margin=1))
