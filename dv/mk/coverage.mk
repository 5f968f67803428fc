# line, branch and cover-point coverage of the shipped rtl over the tests of make test

COVERAGE_BUILD      := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_REPORT     := $(COVERAGE_BUILD)/report.txt
COVERAGE_MIN        ?= 90

# a coverage build names each run's data file itself, see coverage_file.cpp
ifeq ($(COVERAGE),1)
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt \
	$(abspath dv/coverage/coverage_file.cpp) -LDFLAGS -Wl,--wrap=_ZN16VerilatedContext11commandArgsEiPPKc
export COVERAGE_DATA := $(abspath $(BUILD))/data
endif

.PHONY: coverage coverage-report

# the tests run once, in the coverage build, and their summary is that of make test
coverage:
	@rm -rf $(COVERAGE_BUILD)/data $(COVERAGE_BUILD)/merged.dat $(COVERAGE_REPORT)
	@mkdir -p $(COVERAGE_BUILD)/data
	@status=0; $(MAKE) --no-print-directory test BUILD=$(COVERAGE_BUILD) COVERAGE=1 || status=1; \
	  $(MAKE) --no-print-directory coverage-report || status=1; exit $$status

coverage-report:
	@ls $(COVERAGE_BUILD)/data/*.dat >/dev/null 2>&1 || { echo "FAIL coverage: no coverage data in $(COVERAGE_BUILD)/data"; exit 1; }
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/data/*.dat
	python3 dv/coverage/report.py --data $(COVERAGE_BUILD)/merged.dat --exclusions $(COVERAGE_EXCLUSIONS) \
		--rtl $(RTL_DIR) --min $(COVERAGE_MIN) | tee $(COVERAGE_REPORT); exit $${PIPESTATUS[0]}

# every variance code through the table unit, two runs of the table test against the reference
TESTS += sova_tables_sweep

.PHONY: test-sova_tables_sweep

test-sova_tables_sweep: VERILATOR_SIM_FLAGS += -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
test-sova_tables_sweep:
	@mkdir -p $(BUILD)/sova/tables_sweep
	python3 dv/sova/tables_sweep.py $(BUILD)/sova/tables_sweep
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME -Wno-MULTITOP --top-module tb_sova_tables \
		-F $(RTL_DIR)/sova.f -F $(RTL_DIR)/sova_sim.f dv/sova/tb_sova_tables.sv \
		--Mdir $(BUILD)/sova/tables_sweep/obj -o tb_sova_tables
	@rm -f $(BUILD)/sova/tables_sweep/run.log
	@set -e; for part in 0 1; do \
	  $(BUILD)/sova/tables_sweep/obj/tb_sova_tables +dir=$(BUILD)/sova/tables_sweep/part$$part \
	    +verilator+seed+3 +verilator+rand+reset+2 | tee -a $(BUILD)/sova/tables_sweep/run.log; \
	done
	@test $$(grep -c '^PASS tb_sova_tables' $(BUILD)/sova/tables_sweep/run.log) -eq 2
