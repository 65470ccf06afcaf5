# Bus interface unit: lint, elaboration and unit test

UNITS += jc_biu
HARTED_UNITS += jc_biu
TESTS += test-jc_biu

BIU_BUILD := $(BUILD)/biu
BIU_LIST := rtl/jc_biu/jc_biu.f
BIU_TB := dv/sva/jc_sva_pkg.sv dv/sva/jc_axi_checker.sv dv/sva/jc_apb_checker.sv dv/sva/jc_bi_checker.sv \
  dv/sva/jc_biu_checker.sv dv/units/jc_biu/jc_biu_tb_pkg.sv dv/units/jc_biu/jc_biu_axi_slave.sv \
  dv/units/jc_biu/jc_biu_bench.sv dv/units/jc_biu/jc_biu_bind.sv dv/units/jc_biu/jc_biu_proof_bind.sv \
  dv/units/jc_biu/tb_jc_biu.sv
BIU_INC := -Irtl/include -Idv/units/jc_biu

# One testbench runs the smt2 and st1 builds side by side; its seeds are fixed inside
.PHONY: test-jc_biu
test-jc_biu:
	@mkdir -p $(BIU_BUILD)
	@echo "test-jc_biu: Verilator build"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(BIU_INC) \
	  -F $(BIU_LIST) $(BIU_TB) --top-module tb_jc_biu -j 2 -CFLAGS -O0 \
	  -Mdir $(BIU_BUILD)/obj_tb -o tb_jc_biu > $(BIU_BUILD)/verilate.log 2>&1 \
	  || { tail -30 $(BIU_BUILD)/verilate.log; exit 1; }
	@$(call vlt_slim,$(BIU_BUILD)/obj_tb,tb_jc_biu)
	@echo "test-jc_biu: Verilator run"
	@$(BIU_BUILD)/obj_tb/tb_jc_biu > $(BIU_BUILD)/verilator.log 2>&1; status=$$?; \
	  grep '^tb_jc_biu\|Assertion\|%Error\|FAIL' $(BIU_BUILD)/verilator.log | tail -60; [ $$status -eq 0 ]
	@grep -q '^tb_jc_biu: [0-9]* passed, 0 failed' $(BIU_BUILD)/verilator.log
	@echo "test-jc_biu: simulator"
	@$(POPPY_SIM) $(BIU_INC) -F $(BIU_LIST) $(BIU_TB) --top tb_jc_biu --seed $(SEED) \
	  > $(BIU_BUILD)/sim.log 2>&1; status=$$?; \
	  grep '^tb_jc_biu\|ERROR\|[Ee]rror\|FAIL' $(BIU_BUILD)/sim.log | tail -60; [ $$status -eq 0 ]
	@grep -q '^tb_jc_biu: [0-9]* passed, 0 failed' $(BIU_BUILD)/sim.log

# Proofs of the read IDs and of the write-back and read order; an undecided proof, a failed
# bounded proof or an unreached cover fails
FORMAL += formal-jc_biu
SBY ?= sby
.PHONY: formal-jc_biu

formal-jc_biu:
	@mkdir -p $(BIU_BUILD)/formal
	@echo "formal-jc_biu: read ID order (k-induction), write-back and read order (bounded, 14 steps), reachability (cover, 14 steps)"
	@cd dv/formal/jc_biu && $(SBY) -f --prefix $(abspath $(BIU_BUILD))/formal/jc_biu jc_biu.sby \
	  > $(abspath $(BIU_BUILD))/formal/sby.log 2>&1; status=$$?; \
	  grep 'summary: \|DONE' $(abspath $(BIU_BUILD))/formal/sby.log; [ $$status -eq 0 ]
	@for t in rid order reach; do grep -q 'DONE (PASS' $(BIU_BUILD)/formal/jc_biu_$$t/logfile.txt || \
	  { echo "formal-jc_biu: task $$t did not pass"; exit 1; }; done
	@echo "formal-jc_biu: all three tasks passed"
