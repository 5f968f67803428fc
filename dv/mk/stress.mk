# seeded stress of the detector bank's scheduling at the top level, on the shared top-level binary

STRESS_BUILD := $(BUILD)/stress

# $(1) seed, $(2) generator options, $(3) more plusargs
define stress_top_test
TESTS += top_sched_stress_$(1)
.PHONY: test-top_sched_stress_$(1)
test-top_sched_stress_$(1): $(SP_TOP_BIN)
	@mkdir -p $(STRESS_BUILD)
	python3 dv/scripts/sched_stress_case.py --seed $(1) --base dv/tests/cases/sched_stress.case \
		--out $(STRESS_BUILD)/sched_stress_$(1).case $(2)
	$(SP_TOP_BIN) $(SP_SIM_RUN) +verilator+seed+$(1) +ldpc_seed=$(1) +name=top_sched_stress_$(1) \
		+case=$(STRESS_BUILD)/sched_stress_$(1).case +test=stream $(3)
endef

# long replays, each packet sent twice and none asked for while one is outstanding, both sinks
# always ready
$(eval $(call stress_top_test,11,--min-bits 2048 --repeat 2 --queue-max 1,+stall=0 +rstall=0))
# every third sector asked for while it is read, at most two outstanding, replay stalls with bursts
$(eval $(call stress_top_test,2,--early 1 --every 3 --queue-max 2,+stall=0 +rstall=10 +rstall_burst=400))
# every codeword asked for after its line packet, at most two outstanding, long replay stalls, and
# medium reads in half the runs behind a long read
$(eval $(call stress_top_test,3,--queue-max 2 --medium 1,+stall=0 +rstall=30 +rstall_burst=2000))
# as the first with a few replay stalls
$(eval $(call stress_top_test,4,--min-bits 2048 --repeat 2 --queue-max 1,+stall=0 +rstall=5))
# codewords of 1,024 bits or more, each sent three times, and medium reads, both sinks stalled; a
# codeword that loses beats in the line fifo or is dropped whole must carry the overflow flag or be
# reported on evt_llr_drop
$(eval $(call stress_top_test,5,--min-bits 1024 --repeat 3 --queue-max 1 --medium 1,+stall=2 +stall_burst=600 +rstall=10 +llr_loss=1))
