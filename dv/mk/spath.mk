# sample-path rework: adaptation, loop-delay, acquisition and flush tests

SPATH_BUILD := $(BUILD)/spath
# noise-free timing error bound at preamble bit 80, in T, from the timing chapter (Noise bound)
SPATH_R14_LIMIT := 0.04

# top level on the shared sample-path binary
TESTS += top_static_fir top_lms_asperity top_zone_targets top_learned_hold top_wb_eq_same_zone

$(eval $(call sp_top_test,top_static_fir,static_fir.case,41,+test=stream +fir_check))
$(eval $(call sp_top_test,top_lms_asperity,lms_asperity.case,42,+test=stream))
$(eval $(call sp_top_test,top_zone_targets,zone_targets.case,43,+test=stream))
$(eval $(call sp_top_test,top_learned_hold,learned_hold.case,44,+test=stream))
$(eval $(call sp_top_test,top_wb_eq_same_zone,wb_eq_same_zone.case,45,+test=stream +llr_model=1))

# a first read at -0.3 % on a channel seed whose sector slipped: any cycle slip fails
TESTS += top_slip_first_read
$(eval $(call sp_top_test,top_slip_first_read,slip_first_read.case,46,+test=stream +max_slips=0))

# framer spacing: the next bit 0 in the cycle of the previous sector's last fr_ word, and the gate low
# one cycle less than the format allows
TESTS += top_spacing_shortest top_gate_fast
$(eval $(call sp_top_test,top_spacing_shortest,spacing_shortest.case,47,+test=stream +spacing=0))
$(eval $(call sp_top_test,top_gate_fast,gate_fast.case,48,+test=stream))

# table pool: codeword starts 37 cycles apart keep both sectors, 36 apart drop the second with POOL_EXHAUSTED
TESTS += top_pool_spacing_37 top_pool_spacing_36
$(eval $(call sp_top_test,top_pool_spacing_37,pool_spacing_37.case,49,+test=stream +pool_drop=256 +sos_spacing=37))
$(eval $(call sp_top_test,top_pool_spacing_36,pool_spacing_36.case,50,+test=stream +pool_drop=42 +sos_spacing=36))

# top level on the target binary, with the llr stream against the models
TESTS += spath_slip_plus spath_slip_minus spath_lms_detuned spath_r15_last_sector spath_r15_abort
TESTS += spath_r13_acquisition spath_r14_noise_free

.PHONY: test-spath_slip_plus test-spath_slip_minus test-spath_lms_detuned test-spath_r15_last_sector
.PHONY: test-spath_r15_abort test-spath_r13_acquisition test-spath_r14_noise_free

# $(1) log name, $(2) plusargs
define spath_run
	@mkdir -p $(SPATH_BUILD)
	$(DET_TOP) $(2) $(DET_SIM_RUN) | tee $(SPATH_BUILD)/$(1).log
	@grep -q '^det top: PASS' $(SPATH_BUILD)/$(1).log
endef

# tracking loop at the ber 1e-3 point with the lms running: any slip fails
test-spath_slip_plus: det-top
	$(call spath_run,slip_plus,+seed=51 +sectors=3 +length=36864 +snr=18.2 +offset=0.003 +phase=0.3 \
		+wb=2 +adapt=3 +max_slips=0 +expect_all=0 +latency=700)

test-spath_slip_minus: det-top
	$(call spath_run,slip_minus,+seed=52 +sectors=3 +length=36864 +snr=18.2 +offset=-0.003 +phase=0.8 \
		+wb=2 +adapt=3 +max_slips=0 +expect_all=0 +latency=700)

# every sector starts from adapted taps detuned by 30 percent and must still read at the 1e-3 point
test-spath_lms_detuned: det-top
	$(call spath_run,lms_detuned,+seed=53 +sectors=3 +length=36864 +snr=18.2 +detune=0.3 +adapt=3 \
		+ber_max=1.3e-3 +e2e=1 +latency=700)

# a read that ends with a complete sector, and one that ends with an abort mid-codeword
test-spath_r15_last_sector: det-top
	$(call spath_run,r15_last_sector,+seed=54 +sectors=1 +length=4096 +snr=24 +wb=4 +adapt=3 +e2e=1 +latency=700)

test-spath_r15_abort: det-top
	$(call spath_run,r15_abort,+seed=55 +sectors=2 +length=4096 +snr=24 +wb=4 +adapt=3 +e2e=1 \
		+drops=2222 +expect_missed=0 +latency=700)

# acquisition at 24 dB from 4 phases, first read and learned frequency, 8 sectors a condition
test-spath_r13_acquisition: det-top det-double
	BUILD=$(BUILD) OUT=$(SPATH_BUILD)/acquisition SNRS=24 PHASES=4 SEEDS=8 TOOLS=rtl bash dv/targets/targets.sh acquisition

# noise-free acquisition from 16 phases: the error at preamble bit 80 within the timing chapter's bound
test-spath_r14_noise_free: det-top det-double
	BUILD=$(BUILD) OUT=$(SPATH_BUILD)/noise_free PHASES=16 LIMIT=$(SPATH_R14_LIMIT) bash dv/targets/targets.sh noise-free

# measured targets, outside make test
.PHONY: target-acquisition-all target-slip-lms target-ber-lms target-ber-detuned target-r4-wb target-slip-first-read

# r4 bounds: move of the taps' 2T phase delay (samples) and sector mean timing error (T)
SPATH_R4_DELAY := 0.1
SPATH_R4_PHASE := 0.1

# 16 phases at -0.3 %, 0 and +0.3 %, first read and learned frequency, 20 sectors a condition,
# at the ber 1e-3 point and at 24 dB, on the rtl and the double model, conditions in ACQ_JOBS jobs
target-acquisition-all: det-top det-double
	BUILD=$(BUILD) OUT=$(BUILD)/det/targets_acq SNRS="18.2 24" ACQ_JOBS=2 bash dv/targets/targets.sh acquisition

target-slip-lms: det-top det-double
	BUILD=$(BUILD) OUT=$(BUILD)/det/targets_slip SNR=18.2 bash dv/targets/targets.sh slip

target-ber-lms: det-top det-double
	BUILD=$(BUILD) OUT=$(BUILD)/det/targets_ber_lms ADAPT=lms bash dv/targets/targets.sh ber

target-ber-detuned: det-top det-double
	BUILD=$(BUILD) OUT=$(BUILD)/det/targets_ber_detuned ADAPT=detuned bash dv/targets/targets.sh ber

# one zone read 200 times with the lms and the timing and equalizer write-back on, at +0.3 % and -0.3 %
target-r4-wb: det-top det-double
	BUILD=$(BUILD) OUT=$(BUILD)/det/targets_r4_wb DELAY_BOUND=$(SPATH_R4_DELAY) PHASE_BOUND=$(SPATH_R4_PHASE) \
		bash dv/targets/targets.sh r4-wb

# the slip run with every sector a first read (timing write-back off)
target-slip-first-read: det-top det-double
	BUILD=$(BUILD) OUT=$(BUILD)/det/targets_slip_first SNR=18.2 ADAPT_SLIP="+adapt=3" bash dv/targets/targets.sh slip

# slips at 17 dB, below the ber 1e-3 point, first reads and learned frequency at both offsets
.PHONY: target-slip-17db
target-slip-17db: det-top det-double
	BUILD=$(BUILD) OUT=$(BUILD)/det/targets_slip_17_first SNR=17 ADAPT_SLIP="+adapt=3" bash dv/targets/targets.sh slip; \
	first=$$?; \
	BUILD=$(BUILD) OUT=$(BUILD)/det/targets_slip_17_learned SNR=17 bash dv/targets/targets.sh slip; \
	learned=$$?; \
	test $$first = 0 -a $$learned = 0

# a first read aborted in its preamble, between the load cycle and the last estimator window word, then
# the least gap and a 512-bit sector; the sweep covers gates of 14 to 21 cycles
TESTS += top_abort_least_gap top_abort_gap_sweep
$(eval $(call sp_top_test,top_abort_least_gap,abort_least_gap.case,51,+test=stream +llr_model=1 +poll_every=4))
$(eval $(call sp_top_test,top_abort_gap_sweep,abort_gap_sweep.case,52,+test=stream +llr_model=1 +poll_every=4))

# a first read with ZPS_SKIP 0 whose EOS word is the last estimator window word, with the next SOS
# word on fe_ right after it because adc_valid stays low through the gate-low gap; the sweep moves
# the EOS word before, at and after the last window word with ZPS_SKIP 0 and 1 and puts 0 to 15
# words between it and the next SOS word, for first reads and learned frequencies. every case runs
# from several channel phases
TESTS += top_zps_zero_gap top_zps_gap_sweep
ZPS_ZERO_GAP_PHASES := 0.3 0.85 1.4 1.95 2.5 3.05 3.6
ZPS_SWEEP_PHASES := 0.3 1.15 2.55 3.8

# $(1) test, $(2) case files, $(3) seed, $(4) channel phases, $(5) more plusargs
define sp_phase_test
.PHONY: test-$(1)
test-$(1): $(SP_TOP_BIN)
	@runs=0; failed=0; for case in $(2); do for phase in $(4); do \
	  runs=$$$$((runs + 1)); \
	  echo "$(1): $$$$case from channel phase $$$$phase"; \
	  $(SP_TOP_BIN) $(SP_SIM_RUN) +verilator+seed+$(3) +name=$(1)_$$$${case%.case}_phase_$$$$phase \
	    +case=dv/tests/cases/$$$$case +channel=phase=$$$$phase $(5) || failed=$$$$((failed + 1)); \
	done; done; \
	test $$$$failed = 0 || { echo "FAIL $(1): $$$$failed of $$$$runs runs failed"; exit 1; }
endef

$(eval $(call sp_phase_test,top_zps_zero_gap,zps_zero_gap.case,53,$(ZPS_ZERO_GAP_PHASES),+test=stream +llr_model=1 +poll_every=4))
$(eval $(call sp_phase_test,top_zps_gap_sweep,zps_gap_sweep.case zps_gap_sweep_skip1.case,54,$(ZPS_SWEEP_PHASES),+test=stream +llr_model=1 +poll_every=4))

# noise-free first reads whose VGA_INIT is the held code or 32 codes below it, from 16 phases at
# -0.3 %, 0 and +0.3 %: TR_LAST_FIT, the AFE codes and the rms timing error over preamble bits 80
# to 95 of every sector, against the timing chapter's noise-free bound. the zero-offset case runs
# from each channel phase, and the other two place each sector at its own phase.
# dv/scripts/acq_vga_step.py writes the cases
TESTS += top_acq_vga_step

ACQ_VGA_STEP_LIMIT := 0.04
ACQ_VGA_STEP_PHASES := 0 0.0625 0.125 0.1875 0.25 0.3125 0.375 0.4375 0.5 0.5625 0.625 0.6875 0.75 \
	0.8125 0.875 0.9375
ACQ_VGA_STEP_READS := 96
ACQ_VGA_STEP_LOGS := $(SP_BUILD)/acq_vga_step

.PHONY: test-top_acq_vga_step
test-top_acq_vga_step: $(SP_TOP_BIN)
	@mkdir -p $(ACQ_VGA_STEP_LOGS)
	@runs=0; failed=0; reads=0; \
	for run in minus:- plus:- $(addprefix zero:,$(ACQ_VGA_STEP_PHASES)); do \
	  case=$${run%%:*}; phase=$${run#*:}; name=top_acq_vga_step_$$case; channel=; \
	  if [ "$$phase" != - ]; then name=$${name}_phase_$$phase; channel=+channel=phase=$$phase; fi; \
	  runs=$$((runs + 1)); \
	  $(SP_TOP_BIN) $(SP_SIM_RUN) +verilator+seed+75 +name=$$name +case=dv/tests/cases/acq_vga_step_$$case.case \
	    $$channel +test=stream +acq_limit=$(ACQ_VGA_STEP_LIMIT) 2>&1 | tee $(ACQ_VGA_STEP_LOGS)/$$name.log; \
	  test $${PIPESTATUS[0]} = 0 || failed=$$((failed + 1)); \
	  reads=$$((reads + $$(grep -Ec '^(acquisition|ACQUISITION): offset' $(ACQ_VGA_STEP_LOGS)/$$name.log))); \
	done; \
	if [ $$failed = 0 ] && [ $$reads = $(ACQ_VGA_STEP_READS) ]; then \
	  echo "PASS top_acq_vga_step: $$runs runs, $$reads first reads"; \
	else \
	  echo "FAIL top_acq_vga_step: $$failed of $$runs runs failed, $$reads of $(ACQ_VGA_STEP_READS) first reads reported"; \
	  exit 1; \
	fi
