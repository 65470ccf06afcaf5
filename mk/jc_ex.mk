# Integer execute unit: lint entry and unit test

UNITS += jc_ex
TESTS += test-jc_ex

JC_EX_DIR = $(BUILD)/jc_ex
JC_EX_TB := dv/sva/jc_ex_checker.sv dv/units/jc_ex/jc_ex_ref_pkg.sv \
  dv/units/jc_ex/jc_ex_env_pkg.sv dv/units/jc_ex/jc_ex_tb.sv
JC_EX_SEEDS = $(SEED) 11

test-jc_ex:
	@echo "test-jc_ex: building the unit test on Verilator"
	@mkdir -p $(JC_EX_DIR)
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --x-assign unique --x-initial unique -Irtl/include -F rtl/jc_ex/jc_ex.f $(JC_EX_TB) \
	  --top-module jc_ex_tb -Mdir $(JC_EX_DIR)/obj -o jc_ex_tb -CFLAGS -O1 \
	  > $(JC_EX_DIR)/verilate.log 2>&1 || { tail -20 $(JC_EX_DIR)/verilate.log; exit 1; }
	@$(call vlt_slim,$(JC_EX_DIR)/obj,jc_ex_tb)
	@set -e; for s in $(JC_EX_SEEDS); do \
	  echo "test-jc_ex: Verilator, seed $$s"; \
	  rc=0; $(JC_EX_DIR)/obj/jc_ex_tb +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 \
	    > $(JC_EX_DIR)/verilator_$$s.log 2>&1 || rc=$$?; \
	  grep -E '^jc_ex_tb|rror' $(JC_EX_DIR)/verilator_$$s.log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^jc_ex_tb: [1-9][0-9]* passed, 0 failed$$' $(JC_EX_DIR)/verilator_$$s.log; then \
	    echo "test-jc_ex: FAILED on Verilator, seed $$s (exit $$rc)"; exit 1; \
	  fi; \
	done
	@set -e; for s in $(JC_EX_SEEDS); do \
	  echo "test-jc_ex: simulator, seed $$s"; \
	  rc=0; $(POPPY_SIM) -F rtl/jc_ex/jc_ex.f $(JC_EX_TB) --top jc_ex_tb --seed $$s \
	    $(POPPY_RANDOM_STATE) +seed=$$s > $(JC_EX_DIR)/sim_$$s.log 2>&1 || rc=$$?; \
	  grep -E '^jc_ex_tb|rror' $(JC_EX_DIR)/sim_$$s.log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^jc_ex_tb: [1-9][0-9]* passed, 0 failed$$' $(JC_EX_DIR)/sim_$$s.log; then \
	    echo "test-jc_ex: FAILED on the simulator, seed $$s (exit $$rc)"; exit 1; \
	  fi; \
	done
