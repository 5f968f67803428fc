# np-sova engine and coefficient tables

SOVA_BUILD := $(BUILD)/sova
SOVA_SIM := $(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME -Wno-MULTITOP
SOVA_RUN := +verilator+rand+reset+2

TESTS += sova_rom sova_tables sova_engine

.PHONY: test-sova_rom test-sova_tables test-sova_engine

test-sova_rom:
	@mkdir -p $(SOVA_BUILD)
	python3 dv/sova/gen_sova_rom.py $(SOVA_BUILD)/wrc_sova_tables_rom.v
	diff rtl/wrc_sova_tables_rom.v $(SOVA_BUILD)/wrc_sova_tables_rom.v
	@echo "PASS sova_rom: committed table equals the generator output"

test-sova_tables:
	@mkdir -p $(SOVA_BUILD)/tables
	python3 dv/sova/sova_ref.py tables $(SOVA_BUILD)/tables
	$(SOVA_SIM) --top-module tb_sova_tables -F $(RTL_DIR)/sova.f -F $(RTL_DIR)/sova_sim.f \
		dv/sova/tb_sova_tables.sv --Mdir $(SOVA_BUILD)/tables/obj -o tb_sova_tables
	$(SOVA_BUILD)/tables/obj/tb_sova_tables +dir=$(SOVA_BUILD)/tables \
		+verilator+seed+3 $(SOVA_RUN) | tee $(SOVA_BUILD)/tables/run.log
	@grep -q '^PASS tb_sova_tables' $(SOVA_BUILD)/tables/run.log

test-sova_engine:
	@mkdir -p $(SOVA_BUILD)/engine
	python3 dv/sova/sova_ref.py engine $(SOVA_BUILD)/engine
	$(SOVA_SIM) --top-module tb_sova_engine -F $(RTL_DIR)/sova.f -F $(RTL_DIR)/sova_sim.f \
		dv/sova/tb_sova_engine.sv --Mdir $(SOVA_BUILD)/engine/obj -o tb_sova_engine
	$(SOVA_BUILD)/engine/obj/tb_sova_engine +dir=$(SOVA_BUILD)/engine \
		$$(cat $(SOVA_BUILD)/engine/engine_counts.txt) \
		+verilator+seed+5 $(SOVA_RUN) | tee $(SOVA_BUILD)/engine/run.log
	@grep -q '^PASS tb_sova_engine' $(SOVA_BUILD)/engine/run.log

# the detector at the top level with the far-off predictors of the noise convergence run;
# the shared top-level binary comes from sample_path.mk, which is read before this file
TESTS += top_sova_far_predictors

.PHONY: test-top_sova_far_predictors

test-top_sova_far_predictors: $(SP_TOP_BIN)
	$(SP_TOP_BIN) $(SP_SIM_RUN) +verilator+seed+48 +name=top_sova_far_predictors \
		+case=dv/tests/cases/sova_far_predictors.case +test=stream +llr_model=1 +asperities=0 +stall=0
