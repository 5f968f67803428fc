# timing recovery unit tests

TIMING_BUILD := $(BUILD)/timing
TIMING_C_SRC := dv/timing/tb_timing_dpi.c dv/model/channel.c dv/model/afe.c
TIMING_LIB := $(TIMING_BUILD)/libtb_timing.a
TIMING_SIM := $(TIMING_BUILD)/tb/tb_timing
TIMING_RTL := $(addprefix $(RTL_DIR)/,$(shell cat $(RTL_DIR)/timing.f $(RTL_DIR)/equalizer.f 2>/dev/null)) \
	$(RTL_DIR)/checkers/wrc_timing_checker.sv

TESTS += timing_acq timing_acq_clean timing_slip timing_learn timing_pullin timing_pullin_high timing_fit_erase

.PHONY: test-timing_acq test-timing_acq_clean test-timing_slip test-timing_learn test-timing_pullin \
	test-timing_pullin_high test-timing_fit_erase

# the channel model is plain c, built by gcc and linked into the simulation
$(TIMING_LIB): $(TIMING_C_SRC) $(wildcard dv/model/*.h) dv/mk/timing.mk
	@mkdir -p $(TIMING_BUILD)/obj
	@set -e; for src in $(TIMING_C_SRC); do \
	  gcc -O2 -Wall -Wextra -std=gnu11 -Idv/model -c $$src -o $(TIMING_BUILD)/obj/$$(basename $$src .c).o; \
	done
	@rm -f $@
	ar rcs $@ $(TIMING_BUILD)/obj/*.o

# the equalizer closes the tracking loop with the design's own decisions
$(TIMING_SIM): $(TIMING_LIB) $(RTL_DIR)/timing.f $(RTL_DIR)/timing_sim.f $(RTL_DIR)/equalizer.f $(TIMING_RTL) dv/timing/tb_timing.sv
	@mkdir -p $(TIMING_BUILD)/tb
	@rm -f $@
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME --top-module tb_timing \
		-F $(RTL_DIR)/timing.f -F $(RTL_DIR)/timing_sim.f -F $(RTL_DIR)/equalizer.f -F $(RTL_DIR)/equalizer_sim.f \
		dv/timing/tb_timing.sv $(abspath $(TIMING_LIB)) \
		-LDFLAGS -lm --Mdir $(TIMING_BUILD)/tb -o tb_timing >$(TIMING_BUILD)/tb.build.log 2>&1 \
		|| { tail -n 30 $(TIMING_BUILD)/tb.build.log; echo "FAIL timing: build"; exit 1; }

# the timing unit harness with sectors cut around the last estimator window word and the adc paused
# in the least gap, so that the next window can start in the word after the last window word
TESTS += unit_timing_spacing unit_timing_spacing_comp
.PHONY: test-unit_timing_spacing test-unit_timing_spacing_comp
$(eval $(call sp_unit_test,unit_timing_spacing,tb_unit_tr,timing,16,200000,+spacing_cuts=1))

# on seed 15 the last acquisition errors of a cut sector reach the loop filter after the next
# sector's commit, which latched another acq_comp
$(eval $(call sp_unit_test,unit_timing_spacing_comp,tb_unit_tr,timing,15,200000,+spacing_cuts=1))

# the timing unit harness with short sectors, fe_afe_step on random window blocks, erased window
# words and zps_skip 0 to 2, so that every split of the window is fitted and loaded and quiet and
# noisy windows meet every marker case
TESTS += unit_timing_marks
.PHONY: test-unit_timing_marks
$(eval $(call sp_unit_test,unit_timing_marks,tb_unit_tr,timing,17,200000,+marks=1))

# directed windows whose N lies at the quiet limit, each with one marked block and loaded as a first
# read with its fit at zps_skip 0 and 1, so that the split or whole-window choice is compared there
TESTS += unit_timing_gate
.PHONY: test-unit_timing_gate
$(eval $(call sp_unit_test,unit_timing_gate,tb_unit_tr,timing,18,60000,+gate=1))

# on seed 102 a cut sector with at most one word before the next sos word also shifts the loop's
# error history with the next sector's acq_comp
TESTS += unit_timing_spacing_history
.PHONY: test-unit_timing_spacing_history
$(eval $(call sp_unit_test,unit_timing_spacing_history,tb_unit_tr,timing,102,200000,+spacing_cuts=1))

test-timing_acq: $(TIMING_SIM)
	$(TIMING_SIM) +verilator+seed+5 +verilator+rand+reset+2 +test=acq +snr=30 +phases=16 \
		| tee $(TIMING_BUILD)/acq.log
	@grep -q '^PASS tb_timing acq' $(TIMING_BUILD)/acq.log

test-timing_slip: $(TIMING_SIM)
	$(TIMING_SIM) +verilator+seed+6 +verilator+rand+reset+2 +test=slip +snr=18.17 +sectors=10 +gaps=1 +memory=1 +reset_at=32000 +drop=-120 \
		| tee $(TIMING_BUILD)/slip.log
	@grep -q '^PASS tb_timing slip' $(TIMING_BUILD)/slip.log

# without noise every run must stay below the bound of the chapter
test-timing_acq_clean: $(TIMING_SIM)
	$(TIMING_SIM) +verilator+seed+7 +verilator+rand+reset+2 +test=acq +snr=0 +phases=16 +per_run=1 \
		| tee $(TIMING_BUILD)/acq_clean.log
	@grep -q '^PASS tb_timing acq' $(TIMING_BUILD)/acq_clean.log

# first reads with the fit held off the true word: peak error after the preamble within the chapter's bound
test-timing_pullin: $(TIMING_SIM)
	$(TIMING_SIM) +verilator+seed+9 +verilator+rand+reset+2 +test=pullin +snr=30 +phases=4 \
		| tee $(TIMING_BUILD)/pullin.log
	@grep -q '^PASS tb_timing pullin' $(TIMING_BUILD)/pullin.log

# the same with the loop gain 20 % above the reference, where the pull-in gear has no phase margin left
test-timing_pullin_high: $(TIMING_SIM)
	$(TIMING_SIM) +verilator+seed+11 +verilator+rand+reset+2 +test=pullin +snr=30 +phases=4 +gain_high=1 \
		| tee $(TIMING_BUILD)/pullin_high.log
	@grep -q '^PASS tb_timing pullin' $(TIMING_BUILD)/pullin_high.log

# a first read with erased lanes in the estimator window reports no fit and does not slip
test-timing_fit_erase: $(TIMING_SIM)
	$(TIMING_SIM) +verilator+seed+10 +verilator+rand+reset+2 +test=fit_erase +snr=30 +phases=4 \
		| tee $(TIMING_BUILD)/fit_erase.log
	@grep -q '^PASS tb_timing fit_erase' $(TIMING_BUILD)/fit_erase.log

test-timing_learn: $(TIMING_SIM)
	$(TIMING_SIM) +verilator+seed+8 +verilator+rand+reset+2 +test=learn +snr=30 \
		| tee $(TIMING_BUILD)/learn.log
	@grep -q '^PASS tb_timing learn' $(TIMING_BUILD)/learn.log

# first-read figures of the timing chapter from the double-precision model (long, outside make test)
.PHONY: timing-fit-sweep timing-first-read-double timing-fit-tail

timing-fit-sweep: det-double
	MODEL=$(DET_BUILD)/double_main OUT=$(TIMING_BUILD)/first_read bash dv/timing/first_read.sh sweep

timing-first-read-double: det-double
	MODEL=$(DET_BUILD)/double_main OUT=$(TIMING_BUILD)/first_read bash dv/timing/first_read.sh sectors

timing-fit-tail: det-double
	MODEL=$(DET_BUILD)/double_main OUT=$(TIMING_BUILD)/first_read bash dv/timing/first_read.sh tail
