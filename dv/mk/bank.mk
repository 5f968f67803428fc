# detector bank and line llr output tests

BANK_BUILD := $(BUILD)/bank
BANK_F     := -F $(RTL_DIR)/ram.f -F $(RTL_DIR)/macros.f -F $(RTL_DIR)/sova.f -F $(RTL_DIR)/detector.f \
	-F $(RTL_DIR)/sova_sim.f -F $(RTL_DIR)/detector_sim.f

TESTS += bank_detector bank_llr_out

.PHONY: test-bank_detector test-bank_llr_out

test-bank_detector:
	@mkdir -p $(BANK_BUILD)/detector
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME -Wno-IMPLICITSTATIC \
		--top-module tb_detector_bank $(BANK_F) dv/bank/tb_detector_bank.sv \
		--Mdir $(BANK_BUILD)/detector -o tb_detector_bank
	$(BANK_BUILD)/detector/tb_detector_bank +verilator+seed+7 +verilator+rand+reset+2 +seed=11 \
		| tee $(BANK_BUILD)/detector/run.log
	$(BANK_BUILD)/detector/tb_detector_bank +verilator+seed+8 +verilator+rand+reset+2 +seed=12 \
		| tee -a $(BANK_BUILD)/detector/run.log
	@test $$(grep -c '^PASS tb_detector_bank' $(BANK_BUILD)/detector/run.log) -eq 2

test-bank_llr_out:
	@mkdir -p $(BANK_BUILD)/llr_out
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-DECLFILENAME -Wno-IMPLICITSTATIC \
		--top-module tb_llr_out $(BANK_F) dv/bank/tb_llr_out.sv \
		--Mdir $(BANK_BUILD)/llr_out -o tb_llr_out
	$(BANK_BUILD)/llr_out/tb_llr_out +verilator+seed+7 +verilator+rand+reset+2 \
		| tee $(BANK_BUILD)/llr_out/run.log
	@grep -q '^PASS tb_llr_out' $(BANK_BUILD)/llr_out/run.log
