# Runahead controller: lint, unit test on both simulators with both hart counts

UNITS += jc_ra
HARTED_UNITS += jc_ra
TESTS += test-jc_ra

RA_BUILD := $(BUILD)/ra
RA_LIST := rtl/jc_ra/jc_ra.f
RA_RTL := $(wildcard rtl/jc_ra/*.v rtl/jc_ra/*.vh rtl/include/*.vh) $(wildcard rtl/common/*)
RA_TB := dv/sva/jc_ra_checker.sv dv/units/jc_ra/jc_ra_bind.sv dv/units/jc_ra/jc_ra_harness.sv \
  dv/units/jc_ra/tb_jc_ra.sv
RA_CYCLES ?= 30000

# Planted guarantee violations and the assertion each one must fire
RA_PLANTS := 1:a_no_commit 2:a_no_trace 3:a_no_csr 4:a_no_trap 5:a_no_drain 6:a_no_locked

RA_VLT_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-jc_ra ra-vlt ra-sim ra-plants
.SECONDARY: $(RA_BUILD)/obj/tb

test-jc_ra: ra-vlt ra-sim ra-plants
	@echo "test-jc_ra: Verilator and the simulator, smt2 and st1, checker self-test: passed"

# One model holds an smt2 and an st1 instance side by side
$(RA_BUILD)/obj/tb: $(RA_RTL) $(RA_TB) mk/jc_ra.mk
	@mkdir -p $(RA_BUILD)
	@echo "test-jc_ra: building the Verilator model"
	@$(VERILATOR) $(RA_VLT_FLAGS) -Irtl/include -F $(RA_LIST) $(RA_TB) --top-module tb_jc_ra \
	  -GCYCLES=$(RA_CYCLES) -Mdir $(RA_BUILD)/obj -o tb \
	  > $(RA_BUILD)/verilate.log 2>&1 || { tail -30 $(RA_BUILD)/verilate.log; exit 1; }
	@$(call vlt_slim,$(RA_BUILD)/obj,tb)

ra-vlt: $(RA_BUILD)/obj/tb
	@echo "test-jc_ra: Verilator, seed $(SEED), from random register contents"
	@$(RA_BUILD)/obj/tb +seed=$(SEED) +verilator+rand+reset+2 2>&1 | tee $(RA_BUILD)/verilator.log | \
	  grep --line-buffered '^tb_jc_ra\|Assertion\|%Error'
	@grep -q '^tb_jc_ra: [1-9][0-9]* passed, 0 failed' $(RA_BUILD)/verilator.log

ra-sim:
	@mkdir -p $(RA_BUILD)
	@echo "test-jc_ra: simulator, seed $(SEED), from random register contents"
	@$(POPPY_SIM) $(POPPY_RANDOM_STATE) -I rtl/include -F $(RA_LIST) $(RA_TB) --top tb_jc_ra \
	  -G CYCLES=$(RA_CYCLES) --seed $(SEED) +seed=$(SEED) 2>&1 | tee $(RA_BUILD)/sim.log | \
	  grep --line-buffered '^tb_jc_ra\|[Ee]rror\|FATAL'
	@grep -q '^tb_jc_ra: [1-9][0-9]* passed, 0 failed' $(RA_BUILD)/sim.log

# Each planted violation must end the run with its own assertion
ra-plants: $(RA_BUILD)/obj/tb
	@set -e; for entry in $(RA_PLANTS); do \
	  plant=$${entry%%:*}; name=$${entry##*:}; log=$(RA_BUILD)/plant_$$plant.log; \
	  if $(RA_BUILD)/obj/tb +seed=$(SEED) +plant=$$plant > $$log 2>&1; then \
	    echo "test-jc_ra: planted violation $$plant was not caught"; exit 1; fi; \
	  if ! grep -q "Assertion failed.*$$name" $$log; then \
	    echo "test-jc_ra: planted violation $$plant did not fire $$name"; tail -5 $$log; exit 1; fi; \
	  echo "test-jc_ra: planted violation $$plant fired $$name"; done
