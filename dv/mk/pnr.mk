# layout in the stock flow from the config and sdc of make synth, one run at a time, outside ci.
# a unit of up to about 40,000 cells is laid out whole, a larger one as its submodules or at a
# size reduced by a parameter of its rtl (PNR_PARAMS_<run>, the flow's VERILOG_TOP_PARAMS).
# pnr-signoff times the routed database at both corners from the final parasitics.
PNR_WORK         := $(abspath $(BUILD))/pnr
PNR_CORES        ?= 4
PNR_MEMORY_LIMIT ?= 18000000
PNR_TIME_LIMIT   ?= 300m

PNR_RUNS := wrc_noise_stats_bits wrc_timing_dd wrc_sova_bm_lane wrc_sample_buffer \
	wrc_farrow_lane wrc_timing_loop wrc_nco wrc_farrow_coef wrc_timing_zps \
	wrc_frontend wrc_framer wrc_aligner wrc_ext_in wrc_regs_zones wrc_noise_stats_update \
	wrc_sova_acs wrc_equalizer_lms wrc_equalizer_error wrc_table_pool wrc_reassembler \
	wrc_llr_out wrc_detector_bank_replay wrc_window_loader wrc_scheduler wrc_equalizer_fir_part \
	wrc_sova_survivor_part

# one of the two bits of a pair, every stage and width of the unit
PNR_TOP_wrc_sova_bm_lane    := wrc_sova_bm
PNR_PARAMS_wrc_sova_bm_lane := BIT_LANES 1

# two of the five output lanes, every stage and width of the filter
PNR_TOP_wrc_equalizer_fir_part    := wrc_equalizer_fir
PNR_PARAMS_wrc_equalizer_fir_part := LANES 2

# twelve of the 48 exchange entries, all sixteen states and every path of an entry
PNR_TOP_wrc_sova_survivor_part    := wrc_sova_survivor
PNR_PARAMS_wrc_sova_survivor_part := SPAN 12

# the sample buffer's macros are placed by hand, see the tcl file
PNR_VARS_wrc_sample_buffer := MACRO_PLACEMENT_TCL=$(CURDIR)/syn/macro_place_sample_buffer.tcl

# $(1) run name
PNR_FLOW = env -u MAKEFLAGS make -s -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(PNR_WORK)/$(1) DESIGN_NAME=$(or $(PNR_TOP_$(1)),$(1)) DESIGN_NICKNAME=$(1) \
	NUM_CORES=$(PNR_CORES) $(if $(PNR_PARAMS_$(1)),VERILOG_TOP_PARAMS="$(PNR_PARAMS_$(1))") \
	$(PNR_VARS_$(1))

# run:top:parameters for the summary, the parameters as a comma list of names and values
PNR_REPORT_ARGS = $(foreach run,$(PNR_RUNS),$(run):$(or $(PNR_TOP_$(run)),$(run)):$(subst \
	$(syn_space),$(syn_comma),$(strip $(PNR_PARAMS_$(run)))))

.PHONY: pnr pnr-summary $(addprefix pnr-,$(PNR_RUNS)) $(addprefix pnr-signoff-,$(PNR_RUNS))

# every run is tried, and pnr fails when one of them fails or does not pass
pnr:
	@failed=; for run in $(PNR_RUNS); do \
		$(MAKE) --no-print-directory pnr-$$run || failed="$$failed $$run"; done; \
	$(MAKE) --no-print-directory pnr-summary && test -z "$$failed"

pnr-summary:
	@mkdir -p $(PNR_WORK)
	python3 syn/report.py --layout $(PNR_WORK) $(PNR_REPORT_ARGS) >$(PNR_WORK)/summary.txt \
		|| { cat $(PNR_WORK)/summary.txt; exit 1; }
	@cat $(PNR_WORK)/summary.txt

$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@mkdir -p $(PNR_WORK)/$*
	ulimit -v $(PNR_MEMORY_LIMIT); timeout $(PNR_TIME_LIMIT) $(call PNR_FLOW,$*) clean_all finish \
		>$(PNR_WORK)/$*/flow.log 2>&1 || { tail -n 30 $(PNR_WORK)/$*/flow.log; exit 1; }
	$(MAKE) --no-print-directory pnr-signoff-$*

$(addprefix pnr-signoff-,$(PNR_RUNS)): pnr-signoff-%:
	ulimit -v $(PNR_MEMORY_LIMIT); $(call PNR_FLOW,$*) RUN_SCRIPT=$(CURDIR)/syn/pnr_signoff.tcl \
		RUN_LOG_NAME_STEM=signoff run >$(PNR_WORK)/$*/signoff.log 2>&1 \
		|| { tail -n 30 $(PNR_WORK)/$*/signoff.log; exit 1; }
