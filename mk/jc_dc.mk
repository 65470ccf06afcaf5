# L1 data cache: lint, elaboration and unit test

UNITS += jc_dc
HARTED_UNITS += jc_dc
TESTS += test-jc_dc

DC_BUILD := $(BUILD)/dc
DC_LIST := rtl/jc_dc/jc_dc.f
DC_BIU_FILES := $(addprefix rtl/jc_biu/,$(filter %.v,$(shell cat rtl/jc_biu/jc_biu.f)))
DC_TB := dv/sva/jc_sva_pkg.sv dv/units/jc_biu/jc_biu_tb_pkg.sv dv/units/jc_biu/jc_biu_axi_slave.sv \
  dv/units/jc_dc/jc_dc_tb_pkg.sv dv/units/jc_dc/jc_dc_scoreboard.sv dv/units/jc_dc/jc_dc_bench.sv \
  dv/sva/jc_axi_checker.sv dv/sva/jc_bi_checker.sv dv/sva/jc_biu_checker.sv dv/sva/jc_dc_checker.sv \
  dv/units/jc_dc/jc_dc_bind.sv dv/units/jc_dc/jc_dc_proof_bind.sv dv/units/jc_dc/tb_jc_dc.sv
DC_INC := -Irtl/include -Irtl/jc_biu -Idv/units/jc_dc
DC_SIM_SRCS := $(DC_INC) -F $(DC_LIST) $(DC_BIU_FILES) $(MACRO_MODELS) $(DC_TB) --top tb_jc_dc --seed $(SEED)

# A port connected at the wrong width fails the build, because the bench's own width warnings are off.
# One testbench runs the smt2 and st1 builds side by side behind jc_biu and the L2 model, with fixed seeds:
# on Verilator, on the simulator, and on the simulator from a random start state of jc_dc
.PHONY: test-jc_dc
test-jc_dc:
	@mkdir -p $(DC_BUILD)
	@echo "test-jc_dc: Verilator build"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wwarn-WIDTH $(DC_INC) \
	  -F $(DC_LIST) $(DC_BIU_FILES) $(MACRO_MODELS) $(DC_TB) --top-module tb_jc_dc -j 2 -CFLAGS -O0 \
	  -Mdir $(DC_BUILD)/obj_tb -o tb_jc_dc > $(DC_BUILD)/verilate.log 2>&1 \
	  || { tail -30 $(DC_BUILD)/verilate.log; exit 1; }
	@$(call vlt_slim,$(DC_BUILD)/obj_tb,tb_jc_dc)
	@! grep -q '%Warning-WIDTH.*Pin connection' $(DC_BUILD)/verilate.log \
	  || { grep '%Warning-WIDTH.*Pin connection' $(DC_BUILD)/verilate.log; exit 1; }
	@echo "test-jc_dc: Verilator run"
	@$(DC_BUILD)/obj_tb/tb_jc_dc +verilator+error+limit+1000000 > $(DC_BUILD)/verilator.log 2>&1; status=$$?; \
	  grep 'done at cycle\|FAIL\|scoreboard: [0-9]\|^tb_jc_dc: ' $(DC_BUILD)/verilator.log | tail -40; \
	  grep -o 'Assertion failed in [a-zA-Z0-9_.]*' $(DC_BUILD)/verilator.log | sort | uniq -c; \
	  [ $$status -eq 0 ] && grep -q '^tb_jc_dc: [0-9]* passed, 0 failed' $(DC_BUILD)/verilator.log
	@echo "test-jc_dc: simulator"
	@$(POPPY_SIM) $(DC_SIM_SRCS) > $(DC_BUILD)/sim.log 2>&1; status=$$?; \
	  grep 'done at cycle\|FAIL\|scoreboard: [0-9]\|^tb_jc_dc: ' $(DC_BUILD)/sim.log | tail -40; \
	  grep -A1 '^ERROR' $(DC_BUILD)/sim.log | grep -o 'Scope: [a-zA-Z0-9_.]*' | sort | uniq -c; \
	  [ $$status -eq 0 ] && grep -q '^tb_jc_dc: [0-9]* passed, 0 failed' $(DC_BUILD)/sim.log
	@echo "test-jc_dc: simulator from a random start state"
	@$(POPPY_SIM) $(DC_SIM_SRCS) $(call POPPY_RANDOM_PART,jc_dc) > $(DC_BUILD)/sim_random.log 2>&1; \
	  status=$$?; \
	  grep 'done at cycle\|FAIL\|scoreboard: [0-9]\|^tb_jc_dc: ' $(DC_BUILD)/sim_random.log | tail -40; \
	  grep -A1 '^ERROR' $(DC_BUILD)/sim_random.log | grep -o 'Scope: [a-zA-Z0-9_.]*' | sort | uniq -c; \
	  [ $$status -eq 0 ] && grep -q '^tb_jc_dc: [0-9]* passed, 0 failed' $(DC_BUILD)/sim_random.log

# Proof of the MSHRs at the unit's sizes; an undecided proof or an unreached cover fails
FORMAL += formal-jc_dc
SBY ?= sby
.PHONY: formal-jc_dc

formal-jc_dc:
	@mkdir -p $(DC_BUILD)/formal
	@echo "formal-jc_dc: MSHR lines, reads, fills and merged requests (k-induction), reachability (cover, 12 steps)"
	@cd dv/formal/jc_dc && $(SBY) -f --prefix $(abspath $(DC_BUILD))/formal/jc_dc_mshr jc_dc_mshr.sby \
	  > $(abspath $(DC_BUILD))/formal/sby.log 2>&1; status=$$?; \
	  grep 'summary: \|DONE' $(abspath $(DC_BUILD))/formal/sby.log; [ $$status -eq 0 ]
	@for t in prove reach; do grep -q 'DONE (PASS' $(DC_BUILD)/formal/jc_dc_mshr_$$t/logfile.txt || \
	  { echo "formal-jc_dc: task $$t did not pass"; exit 1; }; done
	@echo "formal-jc_dc: both tasks passed"
