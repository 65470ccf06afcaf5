# Shared wrappers: RAM wrapper test

TESTS += test-common

COMMON_TB := dv/units/common/tb_ram.sv

test-common:
	@echo "test-common: RAM wrappers on Verilator"
	@mkdir -p $(BUILD)/common
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	  -F rtl/common/common.f $(MACRO_MODELS) $(COMMON_TB) --top-module tb_ram \
	  -Mdir $(BUILD)/common/obj_ram -o tb_ram > $(BUILD)/common/verilate.log 2>&1 \
	  || { tail -20 $(BUILD)/common/verilate.log; exit 1; }
	@$(call vlt_slim,$(BUILD)/common/obj_ram,tb_ram)
	@$(BUILD)/common/obj_ram/tb_ram +seed=$(SEED) | tee $(BUILD)/common/verilator.log | grep '^tb_ram'
	@grep -q '^tb_ram: 1 passed, 0 failed' $(BUILD)/common/verilator.log
	@echo "test-common: RAM wrappers on the simulator"
	@$(POPPY_SIM) -I rtl/include -F rtl/common/common.f $(MACRO_MODELS) $(COMMON_TB) --top tb_ram --seed $(SEED) \
	  | tee $(BUILD)/common/sim.log | grep '^tb_ram'
	@grep -q '^tb_ram: 1 passed, 0 failed' $(BUILD)/common/sim.log
