# Front end: fetch, L1I, alignment and the decode path, tested beside the predictor

UNITS += jc_fe
HARTED_UNITS += jc_fe
TESTS += test-jc_fe

FEF_BUILD := $(BUILD)/fefetch
FEF_LIST := rtl/jc_fe/jc_fe.f
FEF_BP := $(addprefix rtl/jc_bp/,$(filter %.v,$(file < rtl/jc_bp/jc_bp.f)))
FEF_TB := dv/sva/jc_sva_pkg.sv dv/sva/jc_bp_checker.sv dv/sva/jc_fe_decode_checker.sv \
  dv/sva/jc_fe_checker.sv dv/units/jc_fe/jc_fe_dut.sv dv/units/jc_fe/jc_fe_env.sv dv/units/jc_fe/jc_fe_itw_env.sv \
  dv/units/jc_fe/tb_jc_fe.sv
FEF_SRCS := -Irtl/include -Irtl/jc_bp -F $(FEF_LIST) $(FEF_BP) $(MACRO_MODELS) $(FEF_TB)
FEF_GREP := '^jc_fe_env\|^jc_fe_itw_env\|^tb_jc_fe\|Assertion\|%Error\|ERROR\|FATAL'

# One testbench runs both hart counts; the simulator runs it from unknown and from random state
.PHONY: test-jc_fe
test-jc_fe:
	@mkdir -p $(FEF_BUILD)
	@echo "test-jc_fe: Verilator"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(FEF_SRCS) \
	  --top-module tb_jc_fe -CFLAGS -O0 --build-jobs 2 -Mdir $(FEF_BUILD)/obj_tb -o tb_jc_fe \
	  > $(FEF_BUILD)/verilate.log 2>&1 || { tail -30 $(FEF_BUILD)/verilate.log; exit 1; }
	@$(call vlt_slim,$(FEF_BUILD)/obj_tb,tb_jc_fe)
	@$(FEF_BUILD)/obj_tb/tb_jc_fe +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  > $(FEF_BUILD)/verilator.log 2>&1; status=$$?; grep $(FEF_GREP) $(FEF_BUILD)/verilator.log \
	  | tail -40; [ $$status -eq 0 ]
	@grep -q '^tb_jc_fe: [1-9][0-9]* passed, 0 failed' $(FEF_BUILD)/verilator.log
	@echo "test-jc_fe: simulator, unknown start state"
	@$(POPPY_SIM) $(subst -I,-I ,$(FEF_SRCS)) --top tb_jc_fe --seed $(SEED) \
	  > $(FEF_BUILD)/sim.log 2>&1; status=$$?; grep $(FEF_GREP) $(FEF_BUILD)/sim.log | tail -40; \
	  [ $$status -eq 0 ]
	@grep -q '^tb_jc_fe: [1-9][0-9]* passed, 0 failed' $(FEF_BUILD)/sim.log
	@echo "test-jc_fe: simulator, random start state"
	@$(POPPY_SIM) $(subst -I,-I ,$(FEF_SRCS)) --top tb_jc_fe --seed $(SEED) \
	  $(call POPPY_RANDOM_PART,jc_fe) > $(FEF_BUILD)/sim_random.log 2>&1; status=$$?; \
	  grep $(FEF_GREP) $(FEF_BUILD)/sim_random.log | tail -20; [ $$status -eq 0 ]
	@grep -q '^tb_jc_fe: [1-9][0-9]* passed, 0 failed' $(FEF_BUILD)/sim_random.log
