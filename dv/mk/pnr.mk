# layout in the stock flow from the config and sdc of make synth, PNR_JOBS runs at a time, outside ci.
# a unit of up to about 40,000 cells is laid out whole, a larger one as its submodules or at a
# size reduced by a parameter of its rtl (PNR_PARAMS_<run>, the flow's VERILOG_TOP_PARAMS).
# pnr-signoff times the routed database at both corners from the final parasitics.
PNR_WORK         := $(abspath $(BUILD))/pnr
PNR_CORES        ?= 4
PNR_JOBS         ?= 1
PNR_MEMORY_LIMIT ?= 18000000
PNR_TIME_LIMIT   ?= 300m

PNR_RUNS := wrc_noise_stats_bits wrc_timing_dd wrc_sova_bm_lane wrc_sample_buffer \
	wrc_farrow_lane wrc_timing_loop wrc_nco wrc_farrow_coef wrc_timing_zps \
	wrc_frontend wrc_framer wrc_aligner wrc_ext_in wrc_regs_zones wrc_noise_stats_update \
	wrc_sova_acs wrc_equalizer_lms wrc_equalizer_error wrc_table_pool wrc_reassembler \
	wrc_llr_out wrc_detector_bank_replay wrc_equalizer_fir_part wrc_sova_survivor_part \
	wrc_detector_bank_control wrc_detector_bank_lane_glue wrc_sova_engine_glue wrc_equalizer_glue \
	wrc_timing_glue wrc_noise_stats_glue wrc_regs_glue

# one of the two bits of a pair, every stage and width of the unit
PNR_TOP_wrc_sova_bm_lane    := wrc_sova_bm
PNR_PARAMS_wrc_sova_bm_lane := BIT_LANES 1
# the 1,152 table inputs reach flops directly, so every picosecond of clock insertion delay is paid
# in hold buffers on each of them. the clock pin sits mid-edge, and the tree is built of BUFx16f
# over clusters of up to 30 flops within 15 um, which takes out more than 50 ps of the delay.
# hold is repaired with 10 ps to spare for the change from estimated to extracted parasitics.
PNR_VARS_wrc_sova_bm_lane := PRE_IO_PLACEMENT_TCL=$(CURDIR)/syn/pins_wrc_sova_bm_lane.tcl \
	CTS_BUF_LIST=BUFx16f_ASAP7_75t_R CTS_CLUSTER_SIZE=30 CTS_CLUSTER_DIAMETER=15 HOLD_SLACK_MARGIN=10

# the parents' own logic, with the units that have runs of their own cut out (PNR_CUT in
# syn/config.mk). the bank's run keeps its window loader, scheduler and replay output unit.
# wrc_top has no run of its own logic, because it has none: pnr-no-logic synthesizes it with
# every unit cut out and fails if a cell is left.
PNR_NO_LOGIC                         := wrc_top_glue
PNR_TOP_wrc_top_glue                 := wrc_top
PNR_CUT_wrc_top_glue                 := wrc_frontend wrc_timing wrc_equalizer wrc_aligner wrc_framer \
	wrc_sample_buffer wrc_ext_in wrc_regs wrc_noise_stats wrc_detector_bank
PNR_TOP_wrc_detector_bank_control    := wrc_detector_bank
PNR_CUT_wrc_detector_bank_control    := wrc_detector_bank_lane wrc_table_pool wrc_reassembler \
	wrc_llr_out wrc_detector_bank_replay
PNR_TOP_wrc_detector_bank_lane_glue  := wrc_detector_bank_lane
PNR_CUT_wrc_detector_bank_lane_glue  := wrc_sova_engine
PNR_TOP_wrc_sova_engine_glue         := wrc_sova_engine
PNR_CUT_wrc_sova_engine_glue         := wrc_sova_bm wrc_sova_acs wrc_sova_survivor
PNR_TOP_wrc_equalizer_glue           := wrc_equalizer
PNR_CUT_wrc_equalizer_glue           := wrc_equalizer_fir wrc_equalizer_lms wrc_equalizer_error
PNR_TOP_wrc_timing_glue              := wrc_timing
PNR_CUT_wrc_timing_glue              := wrc_farrow_lane wrc_farrow_coef wrc_nco wrc_timing_dd \
	wrc_timing_loop wrc_timing_zps
PNR_TOP_wrc_noise_stats_glue         := wrc_noise_stats
PNR_CUT_wrc_noise_stats_glue         := wrc_noise_stats_bits wrc_noise_stats_update
PNR_TOP_wrc_regs_glue                := wrc_regs
PNR_CUT_wrc_regs_glue                := wrc_regs_zones

# the engine's and the equalizer's own logic have more pins than the core's edge holds at the
# default layers, so their pins also go on M6 and M7 and their cores are larger
PNR_CUT_PIN_LAYERS := IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7"
PNR_VARS_wrc_sova_engine_glue  = $(PNR_CUT_PIN_LAYERS) CORE_UTILIZATION=35 \
	IO_CONSTRAINTS=$(CURDIR)/syn/io_clock_pin.tcl
PNR_VARS_wrc_equalizer_glue    = $(PNR_CUT_PIN_LAYERS) CORE_UTILIZATION=30
PNR_VARS_wrc_noise_stats_glue  = IO_CONSTRAINTS=$(CURDIR)/syn/io_clock_pin.tcl

# the bank's reassembler keeps an order queue of 16, twice its default
PNR_PARAMS_wrc_reassembler := ORDER_DEPTH 16

# two of the five output lanes, every stage and width of the filter, with the side band of the
# equalizer's instance
PNR_TOP_wrc_equalizer_fir_part    := wrc_equalizer_fir
PNR_PARAMS_wrc_equalizer_fir_part := LANES 2 SIDE_W 62

# twelve of the 48 exchange entries, all sixteen states and every path of an entry
PNR_TOP_wrc_sova_survivor_part    := wrc_sova_survivor
PNR_PARAMS_wrc_sova_survivor_part := SPAN 12

# the table pool's inputs feed registers and macros directly, so its clock pin is placed to keep
# the clock latency short. the line fifo's hold repair aims above zero, because the routed
# parasitics take a few picoseconds from the estimate of global routing at the macros' inputs,
# and its core is large enough for the macro placer to tile its eight macros.
PNR_VARS_wrc_table_pool := IO_CONSTRAINTS=$(CURDIR)/syn/io_clock_pin.tcl
PNR_VARS_wrc_llr_out    := HOLD_SLACK_MARGIN=25 CORE_UTILIZATION=35

# the sample buffer's macros are placed by hand, see the tcl file
PNR_VARS_wrc_sample_buffer := MACRO_PLACEMENT_TCL=$(CURDIR)/syn/macro_place_sample_buffer.tcl

# the reassembler's macros are placed by hand in a core sized for their channels, see the tcl
# files, and its clock pin is placed below the clock tree's root
PNR_VARS_wrc_reassembler := CORE_UTILIZATION= DIE_AREA="0 0 136.944 109.62" \
	CORE_AREA="1.026 1.08 135.918 108.54" \
	MACRO_PLACEMENT_TCL=$(CURDIR)/syn/macro_place_reassembler.tcl \
	IO_CONSTRAINTS=$(CURDIR)/syn/io_clock_pin.tcl

# $(1) run name
PNR_FLOW = env -u MAKEFLAGS make -s -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(PNR_WORK)/$(1) DESIGN_NAME=$(or $(PNR_TOP_$(1)),$(1)) DESIGN_NICKNAME=$(1) \
	NUM_CORES=$(PNR_CORES) $(if $(PNR_PARAMS_$(1)),VERILOG_TOP_PARAMS="$(PNR_PARAMS_$(1))") \
	$(if $(PNR_CUT_$(1)),PNR_CUT="$(PNR_CUT_$(1))") $(PNR_VARS_$(1))

# run:top:parameters for the summary, the parameters as a comma list of names and values
PNR_REPORT_ARGS = $(foreach run,$(PNR_RUNS),$(run):$(or $(PNR_TOP_$(run)),$(run)):$(subst \
	$(syn_space),$(syn_comma),$(strip $(PNR_PARAMS_$(run)))))

# $(1) run name
define pnr_no_logic
	@mkdir -p $(PNR_WORK)/$(1)
	$(call PNR_FLOW,$(1)) clean_synth synth >$(PNR_WORK)/$(1)/synth.log 2>&1 \
		|| { tail -n 30 $(PNR_WORK)/$(1)/synth.log; exit 1; }
	python3 syn/report.py --no-logic $(PNR_WORK)/$(1)/results/asap7/$(1)/base/1_2_yosys.v $(PNR_TOP_$(1))

endef

pnr-no-logic:
	$(foreach run,$(PNR_NO_LOGIC),$(call pnr_no_logic,$(run)))

.PHONY: pnr pnr-summary pnr-no-logic $(addprefix pnr-,$(PNR_RUNS)) $(addprefix pnr-signoff-,$(PNR_RUNS))

# every run is tried, PNR_JOBS at a time, and pnr fails when one of them fails or does not pass
pnr:
	@mkdir -p $(PNR_WORK); rm -f $(PNR_WORK)/failed.txt
	@printf '%s\n' $(PNR_RUNS) | xargs -P $(PNR_JOBS) -I RUN sh -c \
		'$(MAKE) --no-print-directory pnr-RUN || echo RUN >>$(PNR_WORK)/failed.txt'
	$(MAKE) --no-print-directory pnr-no-logic || echo no-logic >>$(PNR_WORK)/failed.txt
	$(MAKE) --no-print-directory pnr-summary
	@if [ -s $(PNR_WORK)/failed.txt ]; then echo "failed runs:" $$(cat $(PNR_WORK)/failed.txt); exit 1; fi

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
