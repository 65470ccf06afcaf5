# Load/store unit: lint entry and unit test on both simulators and hart counts

UNITS += jc_lsu
HARTED_UNITS += jc_lsu

TESTS += test-jc_lsu

LSU_BUILD := $(BUILD)/lsu
LSU_LIST := rtl/jc_lsu/jc_lsu.f
LSU_RTL := $(wildcard rtl/jc_lsu/*.v rtl/jc_lsu/*.vh rtl/include/*.vh)
LSU_TB := dv/sva/jc_lsu_checker.sv dv/sva/jc_lsu_rpl_checker.sv dv/units/jc_lsu/jc_lsu_bind.sv dv/units/jc_lsu/jc_lsu_proof_bind.sv \
  dv/units/jc_lsu/tb_jc_lsu.sv
LSU_SIM_CYCLES ?= 4000
LSU_VLT_CYCLES ?= 4000

LSU_VLT_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-jc_lsu
.SECONDARY: $(LSU_BUILD)/obj_h1/tb $(LSU_BUILD)/obj_h2/tb

test-jc_lsu: lsu-vlt-2 lsu-vlt-1 lsu-sim-2 lsu-sim-1
	@echo "test-jc_lsu: Verilator and the simulator, one and two harts: passed"

$(LSU_BUILD)/obj_h%/tb: $(LSU_RTL) $(LSU_TB) mk/jc_lsu.mk
	@mkdir -p $(LSU_BUILD)
	@echo "test-jc_lsu: building the Verilator model, NUM_HARTS=$*"
	@$(VERILATOR) $(LSU_VLT_FLAGS) -Irtl/include -F $(LSU_LIST) $(LSU_TB) --top-module tb_jc_lsu \
	  -GNUM_HARTS=$* -GCYCLES=$(LSU_VLT_CYCLES) -Mdir $(LSU_BUILD)/obj_h$* -o tb \
	  > $(LSU_BUILD)/verilate_h$*.log 2>&1 || { tail -30 $(LSU_BUILD)/verilate_h$*.log; exit 1; }
	@$(call vlt_slim,$(LSU_BUILD)/obj_h$*,tb)

lsu-vlt-%: $(LSU_BUILD)/obj_h%/tb
	@echo "test-jc_lsu: Verilator, NUM_HARTS=$*, seed $(SEED)"
	@$(LSU_BUILD)/obj_h$*/tb +seed=$(SEED) +verilator+rand+reset+2 > $(LSU_BUILD)/verilator_h$*.log 2>&1; \
	  status=$$?; grep '^tb_jc_lsu\|Assertion\|%Error' $(LSU_BUILD)/verilator_h$*.log | tail -12; \
	  [ $$status -eq 0 ]
	@grep -q '^tb_jc_lsu: [1-9][0-9]* passed, 0 failed' $(LSU_BUILD)/verilator_h$*.log

lsu-sim-%:
	@mkdir -p $(LSU_BUILD)
	@echo "test-jc_lsu: simulator, NUM_HARTS=$*, seed $(SEED)"
	@$(POPPY_SIM) $(POPPY_RANDOM_STATE) -I rtl/include -F $(LSU_LIST) $(LSU_TB) --top tb_jc_lsu \
	  -G NUM_HARTS=$* -G CYCLES=$(LSU_SIM_CYCLES) --seed $(SEED) +seed=$(SEED) \
	  > $(LSU_BUILD)/sim_h$*.log 2>&1; status=$$?; \
	  grep '^tb_jc_lsu\|[Ee]rror\|FATAL' $(LSU_BUILD)/sim_h$*.log | tail -12; [ $$status -eq 0 ]
	@grep -q '^tb_jc_lsu: [1-9][0-9]* passed, 0 failed' $(LSU_BUILD)/sim_h$*.log

# Proof of the store queue's drain order at a small size; an undecided proof or an unreached
# cover fails
FORMAL += formal-jc_lsu
SBY ?= sby
.PHONY: formal-jc_lsu

formal-jc_lsu:
	@mkdir -p $(LSU_BUILD)/formal
	@echo "formal-jc_lsu: stores drain in program order, none lost or duplicated (k-induction, 4 entries in use), reachability (cover, 12 steps)"
	@cd dv/formal/jc_lsu && $(SBY) -f --prefix $(abspath $(LSU_BUILD))/formal/jc_lsu jc_lsu.sby \
	  > $(abspath $(LSU_BUILD))/formal/sby.log 2>&1; status=$$?; \
	  grep 'summary: \|DONE' $(abspath $(LSU_BUILD))/formal/sby.log; [ $$status -eq 0 ]
	@for t in prove reach; do grep -q 'DONE (PASS' $(LSU_BUILD)/formal/jc_lsu_$$t/logfile.txt || \
	  { echo "formal-jc_lsu: task $$t did not pass"; exit 1; }; done
	@echo "formal-jc_lsu: both tasks passed"
