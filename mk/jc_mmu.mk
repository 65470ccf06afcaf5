# Memory management unit: lint entry and unit test

UNITS += jc_mmu
HARTED_UNITS += jc_mmu
TESTS += test-jc_mmu

MMU_BUILD = $(BUILD)/mmu
MMU_LIST := rtl/jc_mmu/jc_mmu.f
MMU_TB := dv/sva/jc_sva_pkg.sv dv/sva/jc_mmu_checker.sv dv/units/jc_mmu/jc_mmu_tb_pkg.sv \
  dv/units/jc_mmu/jc_mmu_bench.sv dv/units/jc_mmu/jc_mmu_bind.sv dv/units/jc_mmu/tb_jc_mmu.sv

# One testbench runs the smt2 and st1 builds side by side; its seeds are fixed inside
.PHONY: test-jc_mmu
test-jc_mmu:
	@mkdir -p $(MMU_BUILD)
	@echo "test-jc_mmu: Verilator build"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	  -F $(MMU_LIST) $(MACRO_MODELS) $(MMU_TB) --top-module tb_jc_mmu -j 2 --output-split-cfuncs 2000 \
	  -MAKEFLAGS OPT_FAST=-Og -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-Og \
	  -Mdir $(MMU_BUILD)/obj_tb -o tb_jc_mmu > $(MMU_BUILD)/verilate.log 2>&1 \
	  || { tail -30 $(MMU_BUILD)/verilate.log; exit 1; }
	@$(call vlt_slim,$(MMU_BUILD)/obj_tb,tb_jc_mmu)
	@echo "test-jc_mmu: Verilator run"
	@$(MMU_BUILD)/obj_tb/tb_jc_mmu > $(MMU_BUILD)/verilator.log 2>&1; status=$$?; \
	  grep '^tb_jc_mmu\|Assertion\|%Error\|ERROR' $(MMU_BUILD)/verilator.log | tail -60; [ $$status -eq 0 ]
	@grep -q '^tb_jc_mmu: [1-9][0-9]* passed, 0 failed' $(MMU_BUILD)/verilator.log
	@echo "test-jc_mmu: simulator"
	@$(POPPY_SIM) -I rtl/include -F $(MMU_LIST) $(MACRO_MODELS) $(MMU_TB) --top tb_jc_mmu --seed $(SEED) \
	  > $(MMU_BUILD)/sim.log 2>&1; status=$$?; \
	  grep '^tb_jc_mmu\|ERROR\|[Ee]rror\|FAIL' $(MMU_BUILD)/sim.log | tail -60; [ $$status -eq 0 ]
	@grep -q '^tb_jc_mmu: [1-9][0-9]* passed, 0 failed' $(MMU_BUILD)/sim.log
