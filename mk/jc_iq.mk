# Issue queues and register files: lint, elaboration and unit test

UNITS += jc_iq
HARTED_UNITS += jc_iq
TESTS += test-jc_iq

IQ_BUILD := $(BUILD)/iq
IQ_LIST := rtl/jc_iq/jc_iq.f
IQ_TB := dv/sva/jc_sva_pkg.sv dv/sva/jc_iq_checker.sv dv/units/jc_iq/jc_iq_bind.sv \
  dv/units/jc_iq/jc_iq_bench.sv dv/units/jc_iq/tb_jc_iq.sv
IQ_GREP := '^tb_jc_iq\|^jc_iq_bench\|Assertion\|%Error\|ERROR\|FATAL'

# One testbench runs the smt2 and st1 builds side by side. The simulator runs 20,000 cycles
# from unknown and from random start states. Verilator runs 4,000, because its model of the
# unit builds and runs several times slower.
.PHONY: test-jc_iq
test-jc_iq:
	@mkdir -p $(IQ_BUILD)
	@echo "test-jc_iq: Verilator build"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	  -F $(IQ_LIST) $(MACRO_MODELS) $(IQ_TB) --top-module tb_jc_iq -GCYCLES=4000 -CFLAGS -O0 --build-jobs 2 \
	  -Mdir $(IQ_BUILD)/obj_tb -o tb_jc_iq > $(IQ_BUILD)/verilate.log 2>&1 \
	  || { tail -30 $(IQ_BUILD)/verilate.log; exit 1; }
	@echo "test-jc_iq: Verilator run"
	@$(IQ_BUILD)/obj_tb/tb_jc_iq +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  > $(IQ_BUILD)/verilator.log 2>&1; status=$$?; grep $(IQ_GREP) $(IQ_BUILD)/verilator.log | tail -40; \
	  [ $$status -eq 0 ]
	@grep -q '^tb_jc_iq: [0-9]* passed, 0 failed' $(IQ_BUILD)/verilator.log
	@echo "test-jc_iq: simulator, unknown start state"
	@$(POPPY_SIM) -I rtl/include -F $(IQ_LIST) $(MACRO_MODELS) $(IQ_TB) --top tb_jc_iq --seed $(SEED) \
	  +seed=$(SEED) > $(IQ_BUILD)/sim.log 2>&1; status=$$?; grep $(IQ_GREP) $(IQ_BUILD)/sim.log | tail -40; \
	  [ $$status -eq 0 ]
	@grep -q '^tb_jc_iq: [0-9]* passed, 0 failed' $(IQ_BUILD)/sim.log
	@echo "test-jc_iq: simulator, random start state"
	@$(POPPY_SIM) -I rtl/include -F $(IQ_LIST) $(MACRO_MODELS) $(IQ_TB) --top tb_jc_iq --seed $(SEED) \
	  +seed=$(SEED) $(call POPPY_RANDOM_PART,jc_iq) > $(IQ_BUILD)/sim_random.log 2>&1; \
	  status=$$?; grep $(IQ_GREP) $(IQ_BUILD)/sim_random.log | tail -40; [ $$status -eq 0 ]
	@grep -q '^tb_jc_iq: [0-9]* passed, 0 failed' $(IQ_BUILD)/sim_random.log
