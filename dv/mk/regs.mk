# register block and ram wrapper unit tests

REGS_BUILD := $(BUILD)/regs

TESTS += regs_ram

.PHONY: test-regs_ram

test-regs_ram:
	@mkdir -p $(REGS_BUILD)/ram
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME -Wno-MULTITOP --top-module tb_ram \
		-F $(RTL_DIR)/ram.f -F $(RTL_DIR)/macros.f $(RTL_DIR)/checkers/wrc_ram_checker.sv dv/regs/tb_ram.sv \
		--Mdir $(REGS_BUILD)/ram -o tb_ram
	$(REGS_BUILD)/ram/tb_ram +verilator+seed+7 +verilator+rand+reset+2 | tee $(REGS_BUILD)/ram/run.log
	@grep -q '^PASS tb_ram' $(REGS_BUILD)/ram/run.log

TESTS += regs_unit

.PHONY: test-regs_unit

test-regs_unit:
	@mkdir -p $(REGS_BUILD)/unit
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME --top-module tb_regs \
		-CFLAGS "-I$(CURDIR)/sw" -F $(RTL_DIR)/regs.f -F $(RTL_DIR)/regs_sim.f -F $(RTL_DIR)/ram.f -Idv/regs \
		dv/regs/tb_regs.sv dv/regs/regs_table.c --Mdir $(REGS_BUILD)/unit -o tb_regs
	$(REGS_BUILD)/unit/tb_regs +verilator+seed+11 +verilator+rand+reset+2 | tee $(REGS_BUILD)/unit/run.log
	@grep -q '^PASS tb_regs' $(REGS_BUILD)/unit/run.log

TESTS += regs_map

.PHONY: test-regs_map

test-regs_map:
	@mkdir -p $(REGS_BUILD)/map
	python3 dv/regs/check_regmap.py . $(REGS_BUILD)/map
