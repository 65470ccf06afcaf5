# Branch predictor

UNITS += jc_bp
HARTED_UNITS += jc_bp
TESTS += test-jc_bp

BP_BUILD := $(BUILD)/bp
BP_LIST := rtl/jc_bp/jc_bp.f
BP_TB := dv/sva/jc_sva_pkg.sv dv/sva/jc_bp_checker.sv dv/units/jc_bp/jc_bp_tb_pkg.sv \
  dv/units/jc_bp/jc_bp_env.sv dv/units/jc_bp/tb_jc_bp.sv
BP_GREP := '^jc_bp_env\|^tb_jc_bp\|Assertion\|%Error\|ERROR\|FATAL'

# One testbench runs both hart counts; the simulator runs it from unknown and from random start states
.PHONY: test-jc_bp
test-jc_bp:
	@mkdir -p $(BP_BUILD)
	@echo "test-jc_bp: Verilator"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	  -F $(BP_LIST) $(MACRO_MODELS) $(BP_TB) --top-module tb_jc_bp -CFLAGS -O1 --build-jobs 2 \
	  -Mdir $(BP_BUILD)/obj_tb -o tb_jc_bp > $(BP_BUILD)/verilate.log 2>&1 \
	  || { tail -30 $(BP_BUILD)/verilate.log; exit 1; }
	@$(call vlt_slim,$(BP_BUILD)/obj_tb,tb_jc_bp)
	@$(BP_BUILD)/obj_tb/tb_jc_bp +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  > $(BP_BUILD)/verilator.log 2>&1; status=$$?; grep $(BP_GREP) $(BP_BUILD)/verilator.log | tail -40; \
	  [ $$status -eq 0 ]
	@grep -q '^tb_jc_bp: [1-9][0-9]* passed, 0 failed' $(BP_BUILD)/verilator.log
	@echo "test-jc_bp: simulator, unknown start state"
	@$(POPPY_SIM) -I rtl/include -F $(BP_LIST) $(MACRO_MODELS) $(BP_TB) --top tb_jc_bp --seed $(SEED) \
	  > $(BP_BUILD)/sim.log 2>&1; status=$$?; grep $(BP_GREP) $(BP_BUILD)/sim.log | tail -40; [ $$status -eq 0 ]
	@grep -q '^tb_jc_bp: [1-9][0-9]* passed, 0 failed' $(BP_BUILD)/sim.log
	@echo "test-jc_bp: simulator, random start state"
	@$(POPPY_SIM) -I rtl/include -F $(BP_LIST) $(MACRO_MODELS) $(BP_TB) --top tb_jc_bp --seed $(SEED) \
	  $(call POPPY_RANDOM_PART,jc_bp) > $(BP_BUILD)/sim_random.log 2>&1; status=$$?; \
	  grep '^tb_jc_bp\|Assertion\|%Error\|ERROR\|FATAL' $(BP_BUILD)/sim_random.log | tail -20; [ $$status -eq 0 ]
	@grep -q '^tb_jc_bp: [1-9][0-9]* passed, 0 failed' $(BP_BUILD)/sim_random.log
