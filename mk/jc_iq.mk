# Issue queues and register files: lint, elaboration and unit test

UNITS += jc_iq
HARTED_UNITS += jc_iq
TESTS += test-jc_iq

IQ_BUILD := $(BUILD)/iq
IQ_LIST := rtl/jc_iq/jc_iq.f
IQ_RTL := $(wildcard rtl/jc_iq/*.v rtl/jc_iq/*.vh rtl/common/*.v rtl/common/*.f rtl/include/*.vh) $(IQ_LIST)
IQ_TB := dv/sva/jc_sva_pkg.sv dv/sva/jc_iq_checker.sv dv/units/jc_iq/jc_iq_bind.sv \
  dv/units/jc_iq/jc_iq_bench.sv dv/units/jc_iq/tb_jc_iq.sv
IQ_GREP := '^tb_jc_iq\|^jc_iq_bench\|Assertion\|%Error\|ERROR\|FATAL'
IQ_PASS := '^tb_jc_iq: [1-9][0-9]* passed, 0 failed'
IQ_VLT_JOBS ?= 2
IQ_VLT_CYCLES ?= 4000

# The testbench holds a bench per hart count. Verilator builds one model per bench (BENCHES 2 for
# smt2, 1 for st1), so that make -j builds them side by side, each at IQ_VLT_JOBS compile jobs.
# Verilator runs 4,000 cycles, because its model of the unit builds and runs several times slower.
# The simulator runs 20,000 cycles of both benches from unknown and from random start states.
.PHONY: test-jc_iq iq-sim-unknown iq-sim-random
.SECONDARY: $(IQ_BUILD)/obj_h1/tb_jc_iq $(IQ_BUILD)/obj_h2/tb_jc_iq

test-jc_iq: iq-vlt-2 iq-vlt-1 iq-sim-unknown iq-sim-random
	@for run in verilator_h2 verilator_h1 sim sim_random; do \
	  grep -q $(IQ_PASS) $(IQ_BUILD)/$$run.log || { echo "test-jc_iq: no pass line in $$run.log"; exit 1; }; done
	@echo "test-jc_iq: Verilator with two and one harts, the simulator from unknown and random states: passed"

$(IQ_BUILD)/obj_h%/tb_jc_iq: $(IQ_RTL) $(IQ_TB) $(MACRO_MODELS) mk/jc_iq.mk
	@mkdir -p $(IQ_BUILD)
	@echo "test-jc_iq: Verilator build, NUM_HARTS=$*"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	  -F $(IQ_LIST) $(MACRO_MODELS) $(IQ_TB) --top-module tb_jc_iq -GBENCHES=$* -GCYCLES=$(IQ_VLT_CYCLES) \
	  -CFLAGS -O0 --build-jobs $(IQ_VLT_JOBS) -Mdir $(IQ_BUILD)/obj_h$* -o tb_jc_iq \
	  > $(IQ_BUILD)/verilate_h$*.log 2>&1 || { tail -30 $(IQ_BUILD)/verilate_h$*.log; exit 1; }
	@$(call vlt_slim,$(IQ_BUILD)/obj_h$*,tb_jc_iq)

iq-vlt-%: $(IQ_BUILD)/obj_h%/tb_jc_iq
	@echo "test-jc_iq: Verilator run, NUM_HARTS=$*, seed $(SEED)"
	@$(IQ_BUILD)/obj_h$*/tb_jc_iq +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  > $(IQ_BUILD)/verilator_h$*.log 2>&1; status=$$?; grep $(IQ_GREP) $(IQ_BUILD)/verilator_h$*.log | tail -40; \
	  [ $$status -eq 0 ]
	@grep -q $(IQ_PASS) $(IQ_BUILD)/verilator_h$*.log

iq-sim-unknown:
	@mkdir -p $(IQ_BUILD)
	@echo "test-jc_iq: simulator, unknown start state"
	@$(POPPY_SIM) -I rtl/include -F $(IQ_LIST) $(MACRO_MODELS) $(IQ_TB) --top tb_jc_iq --seed $(SEED) \
	  +seed=$(SEED) > $(IQ_BUILD)/sim.log 2>&1; status=$$?; grep $(IQ_GREP) $(IQ_BUILD)/sim.log | tail -40; \
	  [ $$status -eq 0 ]
	@grep -q $(IQ_PASS) $(IQ_BUILD)/sim.log

iq-sim-random:
	@mkdir -p $(IQ_BUILD)
	@echo "test-jc_iq: simulator, random start state"
	@$(POPPY_SIM) -I rtl/include -F $(IQ_LIST) $(MACRO_MODELS) $(IQ_TB) --top tb_jc_iq --seed $(SEED) \
	  +seed=$(SEED) $(call POPPY_RANDOM_PART,jc_iq) > $(IQ_BUILD)/sim_random.log 2>&1; \
	  status=$$?; grep $(IQ_GREP) $(IQ_BUILD)/sim_random.log | tail -40; [ $$status -eq 0 ]
	@grep -q $(IQ_PASS) $(IQ_BUILD)/sim_random.log
