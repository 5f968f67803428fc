# detector model, engine testbench, llr stream checks and targets

VDET_BUILD   := $(BUILD)/vdet
VDET_CC      := gcc
VDET_CFLAGS  := -O2 -Wall -Wextra -std=gnu11 -Idv/model
VDET_VROOT   := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
VDET_DPI_INC := -I$(VDET_VROOT)/include -I$(VDET_VROOT)/include/vltstd
VDET_SEEDS   := 1 2 3

VDET_SIM_RUN := +verilator+rand+reset+2 +verilator+seed+7

TESTS += vdet_metrics vdet_sova_model vdet_double_model vdet_sova_engine
TESTS += vdet_bank_stream vdet_bank_spacing vdet_bank_overflow

.PHONY: test-vdet_metrics test-vdet_sova_model test-vdet_double_model test-vdet_sova_engine vdet-bank
.PHONY: test-vdet_bank_stream test-vdet_bank_spacing test-vdet_bank_overflow

test-vdet_metrics:
	@mkdir -p $(VDET_BUILD)
	$(VDET_CC) $(VDET_CFLAGS) -o $(VDET_BUILD)/metrics_test dv/model/metrics_test.c dv/model/metrics.c -lm
	$(VDET_BUILD)/metrics_test

test-vdet_sova_model:
	@mkdir -p $(VDET_BUILD)
	$(VDET_CC) $(VDET_CFLAGS) -o $(VDET_BUILD)/sova_model_test dv/model/sova_model_test.c \
		dv/model/sova_model.c dv/model/double_sova.c dv/model/metrics.c -lm
	$(VDET_BUILD)/sova_model_test

# the double-precision chain decodes clean sectors at three offsets without a slip
test-vdet_double_model: vdet-double
	$(VDET_BUILD)/double_main -snr 30 -sectors 3 -length 4096 -offset 0 -max-ber 0
	$(VDET_BUILD)/double_main -snr 30 -sectors 3 -length 4096 -offset 0.003 -phase 0.4 -max-ber 0
	$(VDET_BUILD)/double_main -snr 30 -sectors 3 -length 4096 -offset -0.003 -phase 0.7 -max-ber 0

# the c side is built by gcc; the binary is removed first because verilator
# does not relink when only a user object changes
test-vdet_sova_engine:
	@mkdir -p $(VDET_BUILD)/sova
	$(VDET_CC) $(VDET_CFLAGS) $(VDET_DPI_INC) -c dv/sova/sova_tb.c -o $(VDET_BUILD)/sova/sova_tb.o
	$(VDET_CC) $(VDET_CFLAGS) -c dv/model/sova_model.c -o $(VDET_BUILD)/sova/sova_model.o
	rm -f $(VDET_BUILD)/sova/obj/tb_sova
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME --top-module tb_sova \
		-F $(RTL_DIR)/sova.f -F $(RTL_DIR)/sova_sim.f dv/sova/tb_sova.sv \
		$(abspath $(VDET_BUILD)/sova/sova_tb.o) $(abspath $(VDET_BUILD)/sova/sova_model.o) \
		-LDFLAGS -lm --Mdir $(VDET_BUILD)/sova/obj -o tb_sova
	@rm -f $(VDET_BUILD)/sova/run.log
	@set -e; for seed in $(VDET_SEEDS); do \
	  $(VDET_BUILD)/sova/obj/tb_sova +seed=$$seed +windows=300 +jobs=60 +reset_at=$$((1500 + 9000 * (seed - 1))) \
	    +verilator+seed+$$seed +verilator+rand+reset+2 | tee -a $(VDET_BUILD)/sova/run.log; \
	done
	@test $$(grep -c '^sova tb: PASS' $(VDET_BUILD)/sova/run.log) -eq $(words $(VDET_SEEDS))

VDET_BANK_C := dv/sova/bank_tb.c dv/model/detector_model.c dv/model/sova_model.c
VDET_BANK   := $(VDET_BUILD)/bank/obj/tb_bank

vdet-bank:
	@mkdir -p $(VDET_BUILD)/bank
	@set -e; for src in $(VDET_BANK_C); do \
	  $(VDET_CC) $(VDET_CFLAGS) $(VDET_DPI_INC) -c $$src -o $(VDET_BUILD)/bank/$$(basename $$src .c).o; \
	done
	rm -f $(VDET_BANK)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME -Wno-MULTITOP --top-module tb_bank \
		-F $(RTL_DIR)/detector.f -F $(RTL_DIR)/sova.f -F $(RTL_DIR)/ram.f -F $(RTL_DIR)/macros.f -F $(RTL_DIR)/sova_sim.f \
		-F $(RTL_DIR)/detector_sim.f $(RTL_DIR)/checkers/wrc_ram_checker.sv \
		dv/sova/wrc_llr_axis_checker.sv dv/sova/tb_bank.sv \
		$(foreach src,$(VDET_BANK_C),$(abspath $(VDET_BUILD)/bank/$(basename $(notdir $(src))).o)) \
		-LDFLAGS -lm --Mdir $(VDET_BUILD)/bank/obj -o tb_bank

# $(1) log name, $(2) plusargs
define vdet_bank_run
	$(VDET_BANK) $(2) $(VDET_SIM_RUN) | tee $(VDET_BUILD)/bank/$(1).log
	@grep -q '^bank tb: PASS' $(VDET_BUILD)/bank/$(1).log
endef

test-vdet_bank_stream: vdet-bank
	$(call vdet_bank_run,stream_ready,+seed=1 +sectors=40 +latency=209)
	$(call vdet_bank_run,stream_random,+seed=2 +sectors=60 +ready=85)
	$(call vdet_bank_run,stream_zones,+seed=6 +sectors=40 +ready=90 +zone_period=131)

test-vdet_bank_spacing: vdet-bank
	$(call vdet_bank_run,spacing,+seed=3 +sectors=120 +mode=1)

test-vdet_bank_overflow: vdet-bank
	$(call vdet_bank_run,overflow_long,+seed=5 +sectors=40 +strict=0 +stall_start=3000 +stall_length=9000)
	$(call vdet_bank_run,overflow_random,+seed=7 +sectors=50 +strict=0 +ready=35)

# top level: the llr stream against the detector model fed with the observed fr_* stream
VDET_TOP_C := dv/targets/targets_dpi.c dv/model/detector_model.c dv/model/sova_model.c \
	dv/model/double_chain.c dv/model/double_design.c dv/model/double_sova.c dv/model/metrics.c \
	dv/model/channel.c dv/model/afe.c $(sort $(wildcard dv/model/sample_path*.c))
VDET_TOP   := $(VDET_BUILD)/top/obj/tb_targets

TESTS += vdet_top_llr vdet_top_e2e vdet_top_abort vdet_top_backpressure vdet_top_overflow

.PHONY: vdet-top test-vdet_top_llr test-vdet_top_e2e test-vdet_top_abort
.PHONY: test-vdet_top_backpressure test-vdet_top_overflow

vdet-top:
	@mkdir -p $(VDET_BUILD)/top
	@set -e; for src in $(VDET_TOP_C); do \
	  $(VDET_CC) $(VDET_CFLAGS) $(VDET_DPI_INC) -c $$src -o $(VDET_BUILD)/top/$$(basename $$src .c).o; \
	done
	rm -f $(VDET_TOP)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME -Wno-MULTITOP --top-module tb_targets \
		-F $(RTL_F) -F $(SIM_F) dv/sova/wrc_llr_axis_checker.sv dv/targets/tb_targets.sv \
		$(foreach src,$(VDET_TOP_C),$(abspath $(VDET_BUILD)/top/$(basename $(notdir $(src))).o)) \
		-LDFLAGS -lm --Mdir $(VDET_BUILD)/top/obj -o tb_targets

# $(1) log name, $(2) plusargs
define vdet_top_run
	$(VDET_TOP) $(2) $(VDET_SIM_RUN) | tee $(VDET_BUILD)/top/$(1).log
	@grep -q '^vdet top: PASS' $(VDET_BUILD)/top/$(1).log
endef

test-vdet_top_llr: vdet-top
	$(call vdet_top_run,llr,+seed=1 +sectors=4 +length=4096 +snr=24 +ber_max=1e-3 +latency=700)

test-vdet_top_e2e: vdet-top
	$(call vdet_top_run,e2e,+seed=4 +sectors=3 +length=4096 +snr=24 +e2e=1 +latency=700)

# gate falls in window 0, in the overlap of windows 0 and 1, on the last bit,
# in the tail and before bit 0, with normal sectors in between
test-vdet_top_abort: vdet-top
	$(call vdet_top_run,abort,+seed=5 +sectors=8 +length=4096 +snr=24 +e2e=1 \
		+drops=300:n:480:520:4095:4110:-10 +expect_missed=1 +latency=700)

test-vdet_top_backpressure: vdet-top
	$(call vdet_top_run,backpressure,+seed=2 +sectors=6 +length=4096 +snr=24 +ready=90 +latency=0)

test-vdet_top_overflow: vdet-top
	$(call vdet_top_run,overflow,+seed=3 +sectors=6 +length=4096 +snr=24 +stall_start=2500 \
		+stall_length=7000 +strict=0 +expect_all=0 +expect_overflow=1 +latency=0)

# targets of the requirements, outside make test
VDET_DOUBLE_C := dv/targets/double_main.c dv/model/double_chain.c dv/model/double_design.c \
	dv/model/double_sova.c dv/model/metrics.c dv/model/channel.c dv/model/afe.c

.PHONY: targets target-ber target-acquisition target-slip vdet-double

vdet-double:
	@mkdir -p $(VDET_BUILD)
	$(VDET_CC) $(VDET_CFLAGS) -o $(VDET_BUILD)/double_main $(VDET_DOUBLE_C) -lm

targets: target-ber target-acquisition target-slip

target-ber: vdet-top vdet-double
	BUILD=$(BUILD) bash dv/targets/targets.sh ber

target-acquisition: vdet-top vdet-double
	BUILD=$(BUILD) bash dv/targets/targets.sh acquisition

target-slip: vdet-top vdet-double
	BUILD=$(BUILD) bash dv/targets/targets.sh slip
