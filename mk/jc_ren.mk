# Rename unit: lint, unit test on both simulators and harts, proofs

UNITS += jc_ren
HARTED_UNITS += jc_ren
TESTS += test-jc_ren
FORMAL += formal-jc_ren

SBY ?= sby

REN_BUILD := $(BUILD)/ren
REN_LIST := rtl/jc_ren/jc_ren.f
REN_RTL := $(wildcard rtl/jc_ren/*.v rtl/jc_ren/*.vh rtl/include/*.vh)
REN_TB := dv/sva/jc_ren_checker.sv dv/units/jc_ren/jc_ren_bind.sv dv/units/jc_ren/tb_jc_ren.sv
REN_SIM_CYCLES ?= 30000
REN_VLT_CYCLES ?= 16000

# Small loop unrolling and -O1 on the hot code keep the model's compile short
REN_VLT_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --unroll-count 1 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-jc_ren formal-jc_ren
.SECONDARY: $(REN_BUILD)/obj_h1/tb $(REN_BUILD)/obj_h2/tb

test-jc_ren: ren-vlt-2 ren-vlt-1 ren-sim-2 ren-sim-1
	@echo "test-jc_ren: Verilator and the simulator, one and two harts: passed"

# Verilator model for one hart count, rebuilt when a source changes
$(REN_BUILD)/obj_h%/tb: $(REN_RTL) $(REN_TB) mk/jc_ren.mk
	@mkdir -p $(REN_BUILD)
	@echo "test-jc_ren: building the Verilator model, NUM_HARTS=$*"
	@$(VERILATOR) $(REN_VLT_FLAGS) -Irtl/include -F $(REN_LIST) $(REN_TB) --top-module tb_jc_ren \
	  -GNUM_HARTS=$* -GCYCLES=$(REN_VLT_CYCLES) -Mdir $(REN_BUILD)/obj_h$* -o tb \
	  > $(REN_BUILD)/verilate_h$*.log 2>&1 || { tail -30 $(REN_BUILD)/verilate_h$*.log; exit 1; }
	@$(call vlt_slim,$(REN_BUILD)/obj_h$*,tb)

ren-vlt-%: $(REN_BUILD)/obj_h%/tb
	@echo "test-jc_ren: Verilator, NUM_HARTS=$*, seed $(SEED), from random register contents"
	@$(REN_BUILD)/obj_h$*/tb +seed=$(SEED) +verilator+rand+reset+2 > $(REN_BUILD)/verilator_h$*.log 2>&1; \
	  status=$$?; grep '^tb_jc_ren\|Assertion\|%Error' $(REN_BUILD)/verilator_h$*.log | tail -12; \
	  [ $$status -eq 0 ]
	@grep -q '^tb_jc_ren: [0-9]* passed, 0 failed' $(REN_BUILD)/verilator_h$*.log

ren-sim-%:
	@mkdir -p $(REN_BUILD)
	@echo "test-jc_ren: simulator, NUM_HARTS=$*, seed $(SEED), from random register contents"
	@$(POPPY_SIM) $(POPPY_RANDOM_STATE) -I rtl/include -F $(REN_LIST) $(REN_TB) --top tb_jc_ren \
	  -G NUM_HARTS=$* -G CYCLES=$(REN_SIM_CYCLES) --seed $(SEED) +seed=$(SEED) \
	  > $(REN_BUILD)/sim_h$*.log 2>&1; status=$$?; \
	  grep '^tb_jc_ren\|[Ee]rror\|FATAL' $(REN_BUILD)/sim_h$*.log | tail -12; [ $$status -eq 0 ]
	@grep -q '^tb_jc_ren: [0-9]* passed, 0 failed' $(REN_BUILD)/sim_h$*.log

# Proofs at small sizes; an undecided proof fails
formal-jc_ren:
	@mkdir -p $(REN_BUILD)/formal
	@echo "formal-jc_ren: free list, ownership, snapshots and checkpoint (k-induction)"
	@cd dv/formal/jc_ren && $(SBY) -f --prefix $(abspath $(REN_BUILD))/formal/jc_ren jc_ren.sby \
	  > $(abspath $(REN_BUILD))/formal/sby.log 2>&1; status=$$?; \
	  grep 'summary: \|DONE' $(abspath $(REN_BUILD))/formal/sby.log; [ $$status -eq 0 ]
	@for t in int fp; do grep -q 'DONE (PASS' $(REN_BUILD)/formal/jc_ren_$$t/logfile.txt || \
	  { echo "formal-jc_ren: task $$t did not pass"; exit 1; }; done
	@echo "formal-jc_ren: both tasks proved"
