# detector model, engine testbench, llr stream checks and targets

DET_BUILD   := $(BUILD)/det
DET_CC      := gcc
DET_CFLAGS  := -O2 -Wall -Wextra -std=gnu11 -Idv/model
DET_VROOT   := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
DET_DPI_INC := -I$(DET_VROOT)/include -I$(DET_VROOT)/include/vltstd
DET_SEEDS   := 1 2 3

DET_SIM_RUN := +verilator+rand+reset+2 +verilator+seed+7

TESTS += det_metrics det_sova_model det_double_model det_sova_engine det_sova_corners
TESTS += det_bank_stream det_bank_spacing det_bank_overflow det_bank_corners

.PHONY: test-det_metrics test-det_sova_model test-det_double_model test-det_sova_engine det-bank
.PHONY: test-det_sova_corners test-det_bank_corners det-sova
.PHONY: test-det_bank_stream test-det_bank_spacing test-det_bank_overflow

test-det_metrics:
	@mkdir -p $(DET_BUILD)
	$(DET_CC) $(DET_CFLAGS) -o $(DET_BUILD)/metrics_test dv/model/metrics_test.c dv/model/metrics.c -lm
	$(DET_BUILD)/metrics_test

test-det_sova_model:
	@mkdir -p $(DET_BUILD)
	$(DET_CC) $(DET_CFLAGS) -o $(DET_BUILD)/sova_model_test dv/model/sova_model_test.c \
		dv/model/sova_model.c dv/model/double_sova.c dv/model/metrics.c -lm
	$(DET_BUILD)/sova_model_test

# the double-precision chain decodes clean sectors at three offsets without a slip, and without noise
# marks the commit's code step on its block, fits across it and meets the bound at preamble bit 80, with a
# held vga code near 68 and near 80, with an offset step alone, and with learned frequencies after the first
# sectors
test-det_double_model: det-double
	$(DET_BUILD)/double_main -snr 30 -sectors 3 -length 4096 -offset 0 -max-ber 0
	$(DET_BUILD)/double_main -snr 30 -sectors 3 -length 4096 -offset 0.003 -phase 0.4 -max-ber 0
	$(DET_BUILD)/double_main -snr 30 -sectors 3 -length 4096 -offset -0.003 -phase 0.7 -max-ber 0
	$(DET_BUILD)/double_main -snr 300 -sectors 3 -length 4096 -offset 0.003 -phase 0.4 -check-step 1
	$(DET_BUILD)/double_main -snr 300 -sectors 3 -length 4096 -offset -0.003 -phase 0.7 -lsb 18.6 \
		-vga-init 80 -check-step 1
	$(DET_BUILD)/double_main -snr 300 -sectors 4 -length 4096 -offset 0.003 -phase 0.4 -vga-init 71 \
		-offset-init 8 -check-step 1
	$(DET_BUILD)/double_main -snr 300 -sectors 4 -length 4096 -offset 0.003 -phase 0.4 -lsb 18.6 -vga-init 80 \
		-wb 2 -check-step 1

# the c side is built by gcc; the binary is removed first because verilator
# does not relink when only a user object changes
DET_SOVA := $(DET_BUILD)/sova/obj/tb_sova

det-sova:
	@mkdir -p $(DET_BUILD)/sova
	$(DET_CC) $(DET_CFLAGS) $(DET_DPI_INC) -c dv/sova/sova_tb.c -o $(DET_BUILD)/sova/sova_tb.o
	$(DET_CC) $(DET_CFLAGS) -c dv/model/sova_model.c -o $(DET_BUILD)/sova/sova_model.o
	rm -f $(DET_SOVA)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME --top-module tb_sova \
		-F $(RTL_DIR)/sova.f -F $(RTL_DIR)/sova_sim.f dv/sova/tb_sova.sv \
		$(abspath $(DET_BUILD)/sova/sova_tb.o) $(abspath $(DET_BUILD)/sova/sova_model.o) \
		-LDFLAGS -lm --Mdir $(DET_BUILD)/sova/obj -o tb_sova

test-det_sova_engine: det-sova
	@rm -f $(DET_BUILD)/sova/run.log
	@set -e; for seed in $(DET_SEEDS); do \
	  $(DET_SOVA) +seed=$$seed +windows=300 +jobs=60 +reset_at=$$((1500 + 9000 * (seed - 1))) \
	    +verilator+seed+$$seed +verilator+rand+reset+2 | tee -a $(DET_BUILD)/sova/run.log; \
	done
	@test $$(grep -c '^sova tb: PASS' $(DET_BUILD)/sova/run.log) -eq $(words $(DET_SEEDS))

# every coefficient field at or across its register limits, with the targets at theirs
test-det_sova_corners: det-sova
	@rm -f $(DET_BUILD)/sova/corners.log
	@set -e; for seed in 1 2 3; do \
	  $(DET_SOVA) +seed=$$seed +windows=240 +jobs=24 +corners=1 +reset_at=$$((2500 + 7000 * seed)) \
	    +verilator+seed+$$seed +verilator+rand+reset+2 | tee -a $(DET_BUILD)/sova/corners.log; \
	done
	@test $$(grep -c '^sova tb: PASS' $(DET_BUILD)/sova/corners.log) -eq 3

DET_BANK_C := dv/sova/bank_tb.c dv/model/detector_model.c dv/model/sova_model.c
DET_BANK   := $(DET_BUILD)/bank/obj/tb_bank

det-bank:
	@mkdir -p $(DET_BUILD)/bank
	@set -e; for src in $(DET_BANK_C); do \
	  $(DET_CC) $(DET_CFLAGS) $(DET_DPI_INC) -c $$src -o $(DET_BUILD)/bank/$$(basename $$src .c).o; \
	done
	rm -f $(DET_BANK)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME -Wno-MULTITOP --top-module tb_bank \
		-F $(RTL_DIR)/detector.f -F $(RTL_DIR)/sova.f -F $(RTL_DIR)/ram.f -F $(RTL_DIR)/macros.f -F $(RTL_DIR)/sova_sim.f \
		-F $(RTL_DIR)/detector_sim.f $(RTL_DIR)/checkers/wrc_ram_checker.sv \
		dv/sova/wrc_llr_axis_checker.sv dv/sova/tb_bank.sv \
		$(foreach src,$(DET_BANK_C),$(abspath $(DET_BUILD)/bank/$(basename $(notdir $(src))).o)) \
		-LDFLAGS -lm --Mdir $(DET_BUILD)/bank/obj -o tb_bank

# $(1) log name, $(2) plusargs
define det_bank_run
	$(DET_BANK) $(2) $(DET_SIM_RUN) | tee $(DET_BUILD)/bank/$(1).log
	@grep -q '^bank tb: PASS' $(DET_BUILD)/bank/$(1).log
endef

test-det_bank_stream: det-bank
	$(call det_bank_run,stream_ready,+seed=1 +sectors=40 +latency=209)
	$(call det_bank_run,stream_random,+seed=2 +sectors=60 +ready=85)
	$(call det_bank_run,stream_zones,+seed=6 +sectors=40 +ready=90 +zone_period=131)

# zone fields at or across their register limits, changing under the running sectors
test-det_bank_corners: det-bank
	$(call det_bank_run,corners,+seed=9 +sectors=40 +ready=90 +zone_period=131 +corners=1)

test-det_bank_spacing: det-bank
	$(call det_bank_run,spacing,+seed=3 +sectors=120 +mode=1)

test-det_bank_overflow: det-bank
	$(call det_bank_run,overflow_long,+seed=5 +sectors=40 +strict=0 +stall_start=3000 +stall_length=9000)
	$(call det_bank_run,overflow_random,+seed=7 +sectors=50 +strict=0 +ready=35)

# top level: the llr stream against the detector model fed with the observed fr_* stream
DET_TOP_C := dv/targets/targets_dpi.c dv/model/detector_model.c dv/model/sova_model.c \
	dv/model/double_chain.c dv/model/double_design.c dv/model/double_sova.c dv/model/metrics.c \
	dv/model/channel.c dv/model/afe.c $(sort $(wildcard dv/model/sample_path*.c))
DET_TOP   := $(DET_BUILD)/top/obj/tb_targets

TESTS += det_top_llr det_top_e2e det_top_abort det_top_backpressure det_top_overflow

.PHONY: det-top test-det_top_llr test-det_top_e2e test-det_top_abort
.PHONY: test-det_top_backpressure test-det_top_overflow

det-top:
	@mkdir -p $(DET_BUILD)/top
	@set -e; for src in $(DET_TOP_C); do \
	  $(DET_CC) $(DET_CFLAGS) $(DET_DPI_INC) -c $$src -o $(DET_BUILD)/top/$$(basename $$src .c).o; \
	done
	rm -f $(DET_TOP)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME -Wno-MULTITOP --top-module tb_targets \
		-F $(RTL_F) -F $(SIM_F) dv/sova/wrc_llr_axis_checker.sv dv/targets/tb_targets.sv \
		$(foreach src,$(DET_TOP_C),$(abspath $(DET_BUILD)/top/$(basename $(notdir $(src))).o)) \
		-LDFLAGS -lm --Mdir $(DET_BUILD)/top/obj -o tb_targets

# $(1) log name, $(2) plusargs
define det_top_run
	$(DET_TOP) $(2) $(DET_SIM_RUN) | tee $(DET_BUILD)/top/$(1).log
	@grep -q '^det top: PASS' $(DET_BUILD)/top/$(1).log
endef

test-det_top_llr: det-top
	$(call det_top_run,llr,+seed=1 +sectors=4 +length=4096 +snr=24 +ber_max=1e-3 +latency=700)

test-det_top_e2e: det-top
	$(call det_top_run,e2e,+seed=4 +sectors=3 +length=4096 +snr=24 +e2e=1 +latency=700)

# gate falls in window 0, in the overlap of windows 0 and 1, on the last bit,
# in the tail and before bit 0, with normal sectors in between
test-det_top_abort: det-top
	$(call det_top_run,abort,+seed=5 +sectors=8 +length=4096 +snr=24 +e2e=1 \
		+drops=300:n:480:520:4095:4110:-10 +expect_missed=1 +latency=700)

test-det_top_backpressure: det-top
	$(call det_top_run,backpressure,+seed=2 +sectors=6 +length=4096 +snr=24 +ready=90 +latency=0)

test-det_top_overflow: det-top
	$(call det_top_run,overflow,+seed=3 +sectors=6 +length=4096 +snr=24 +stall_start=2500 \
		+stall_length=7000 +strict=0 +expect_all=0 +expect_overflow=1 +latency=0)

# targets of the requirements, outside make test
DET_DOUBLE_C := dv/targets/double_main.c dv/model/double_chain.c dv/model/double_design.c \
	dv/model/double_sova.c dv/model/metrics.c dv/model/channel.c dv/model/afe.c

.PHONY: targets target-ber target-acquisition target-slip det-double

det-double:
	@mkdir -p $(DET_BUILD)
	$(DET_CC) $(DET_CFLAGS) -o $(DET_BUILD)/double_main $(DET_DOUBLE_C) -lm

targets: target-ber target-acquisition target-slip

target-ber: det-top det-double
	BUILD=$(BUILD) bash dv/targets/targets.sh ber

target-acquisition: det-top det-double
	BUILD=$(BUILD) bash dv/targets/targets.sh acquisition

target-slip: det-top det-double
	BUILD=$(BUILD) bash dv/targets/targets.sh slip
