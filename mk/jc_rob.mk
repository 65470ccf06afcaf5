# Reorder buffer: lint entry and unit test on both simulators, one and two harts in one run

UNITS += jc_rob
HARTED_UNITS += jc_rob
TESTS += test-jc_rob

ROB_BUILD := $(BUILD)/rob
ROB_LIST := rtl/jc_rob/jc_rob.f
ROB_RTL := $(wildcard rtl/jc_rob/*.v rtl/jc_rob/*.vh rtl/include/*.vh rtl/common/*.v)
ROB_TB := dv/sva/jc_sva_pkg.sv dv/sva/jc_rob_checker.sv dv/units/jc_rob/jc_rob_bind.sv \
  dv/units/jc_rob/jc_rob_proof_bind.sv dv/units/jc_rob/tb_jc_rob.sv
ROB_SEEDS ?= 1 2
ROB_CYCLES ?= 12000

# The C++ build dominates the run time: without optimisation it takes half as long, and the
# slower model still runs a seed in a few seconds
ROB_VLT_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-jc_rob rob-vlt rob-sim
.SECONDARY: $(ROB_BUILD)/obj/tb

test-jc_rob: rob-vlt rob-sim
	@echo "test-jc_rob: Verilator and the simulator, one and two harts, seeds $(ROB_SEEDS): passed"

$(ROB_BUILD)/obj/tb: $(ROB_RTL) $(ROB_TB) mk/jc_rob.mk
	@mkdir -p $(ROB_BUILD)
	@echo "test-jc_rob: building the Verilator model with NUM_HARTS 1 and 2"
	@$(VERILATOR) $(ROB_VLT_FLAGS) -Irtl/include -F $(ROB_LIST) $(MACRO_MODELS) $(ROB_TB) \
	  --top-module tb_jc_rob_all -Mdir $(ROB_BUILD)/obj -o tb \
	  > $(ROB_BUILD)/verilate.log 2>&1 || { tail -30 $(ROB_BUILD)/verilate.log; exit 1; }
	@$(call vlt_slim,$(ROB_BUILD)/obj,tb)

rob-vlt: $(ROB_BUILD)/obj/tb
	@set -e; for s in $(ROB_SEEDS); do \
	  echo "test-jc_rob: Verilator, seed $$s, $(ROB_CYCLES) cycles, from random register contents"; \
	  rc=0; $(ROB_BUILD)/obj/tb +seed=$$s +cycles=$(ROB_CYCLES) +verilator+seed+$$s +verilator+rand+reset+2 \
	    > $(ROB_BUILD)/verilator_$$s.log 2>&1 || rc=$$?; \
	  grep -E '^tb_jc_rob(\[[12]\])?: ([0-9]+ passed|ERROR|phase)|rror|Assertion' $(ROB_BUILD)/verilator_$$s.log | tail -16; \
	  if [ $$rc -ne 0 ] || ! grep -q '^tb_jc_rob: [1-9][0-9]* passed, 0 failed$$' $(ROB_BUILD)/verilator_$$s.log; then \
	    echo "test-jc_rob: FAILED on Verilator, seed $$s (exit $$rc)"; exit 1; \
	  fi; \
	done

rob-sim:
	@mkdir -p $(ROB_BUILD)
	@set -e; for s in $(ROB_SEEDS); do \
	  echo "test-jc_rob: simulator, seed $$s, $(ROB_CYCLES) cycles, from random register contents"; \
	  rc=0; $(POPPY_SIM) $(POPPY_RANDOM_STATE) -I rtl/include -F $(ROB_LIST) $(MACRO_MODELS) $(ROB_TB) \
	    --top tb_jc_rob_all --seed $$s +seed=$$s +cycles=$(ROB_CYCLES) > $(ROB_BUILD)/sim_$$s.log 2>&1 || rc=$$?; \
	  grep -E '^tb_jc_rob(\[[12]\])?: ([0-9]+ passed|ERROR|phase)|ERROR|FATAL' $(ROB_BUILD)/sim_$$s.log | tail -16; \
	  if [ $$rc -ne 0 ] || ! grep -q '^tb_jc_rob: [1-9][0-9]* passed, 0 failed$$' $(ROB_BUILD)/sim_$$s.log; then \
	    echo "test-jc_rob: FAILED on the simulator, seed $$s (exit $$rc)"; exit 1; \
	  fi; \
	done

# Proof of the commit choice; an undecided proof fails
FORMAL += formal-jc_rob
SBY ?= sby
.PHONY: formal-jc_rob

formal-jc_rob:
	@mkdir -p $(ROB_BUILD)/formal
	@echo "formal-jc_rob: commit choice in slot order and within the caps (every input, one step)"
	@cd dv/formal/jc_rob && $(SBY) -f --prefix $(abspath $(ROB_BUILD))/formal/jc_rob jc_rob.sby \
	  > $(abspath $(ROB_BUILD))/formal/sby.log 2>&1; status=$$?; \
	  grep 'summary: \|DONE' $(abspath $(ROB_BUILD))/formal/sby.log; [ $$status -eq 0 ]
	@grep -q 'DONE (PASS' $(ROB_BUILD)/formal/jc_rob/logfile.txt || { echo "formal-jc_rob: did not pass"; exit 1; }
	@echo "formal-jc_rob: proved"
