# Floating-point unit: lint entry and unit test
# Vectors are build products of dv/units/jc_fp/gen_fp_vectors.py, one set per seed

UNITS += jc_fp
HARTED_UNITS += jc_fp
TESTS += test-jc_fp

JC_FP_DIR = $(BUILD)/fp
JC_FP_TB := dv/sva/jc_fp_checker.sv dv/units/jc_fp/tb_jc_fp.sv
JC_FP_SEEDS = $(SEED) 11

.PHONY: test-jc_fp
test-jc_fp:
	@mkdir -p $(JC_FP_DIR)
	@set -e; for s in $(JC_FP_SEEDS); do \
	  echo "test-jc_fp: vectors from softfloatpy, seed $$s"; \
	  $(PYTHON) dv/units/jc_fp/gen_fp_vectors.py --out $(JC_FP_DIR)/vec_$$s --seed $$s; \
	done
	@echo "test-jc_fp: building the unit test on Verilator"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --x-assign unique --x-initial unique -Irtl/include -F rtl/jc_fp/jc_fp.f $(JC_FP_TB) \
	  --top-module tb_jc_fp -Mdir $(JC_FP_DIR)/obj -o tb_jc_fp -CFLAGS -O1 \
	  > $(JC_FP_DIR)/verilate.log 2>&1 || { tail -20 $(JC_FP_DIR)/verilate.log; exit 1; }
	@$(call vlt_slim,$(JC_FP_DIR)/obj,tb_jc_fp)
	@set -e; for s in $(JC_FP_SEEDS); do \
	  echo "test-jc_fp: Verilator, seed $$s"; \
	  rc=0; $(JC_FP_DIR)/obj/tb_jc_fp +vectors=$(JC_FP_DIR)/vec_$$s/jc_fp_vectors.txt \
	    +categories=$(JC_FP_DIR)/vec_$$s/jc_fp_categories.txt +seed=$$s \
	    +verilator+seed+$$s +verilator+rand+reset+2 > $(JC_FP_DIR)/verilator_$$s.log 2>&1 || rc=$$?; \
	  grep -E '^tb_jc_fp|rror' $(JC_FP_DIR)/verilator_$$s.log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^tb_jc_fp: [1-9][0-9]* passed, 0 failed$$' $(JC_FP_DIR)/verilator_$$s.log; then \
	    echo "test-jc_fp: FAILED on Verilator, seed $$s (exit $$rc)"; exit 1; \
	  fi; \
	done
	@set -e; for s in $(JC_FP_SEEDS); do \
	  echo "test-jc_fp: simulator, seed $$s"; \
	  rc=0; $(POPPY_SIM) -F rtl/jc_fp/jc_fp.f $(JC_FP_TB) --top tb_jc_fp --seed $$s \
	    $(POPPY_RANDOM_STATE) +vectors=$(JC_FP_DIR)/vec_$$s/jc_fp_vectors.txt \
	    +categories=$(JC_FP_DIR)/vec_$$s/jc_fp_categories.txt +seed=$$s \
	    > $(JC_FP_DIR)/sim_$$s.log 2>&1 || rc=$$?; \
	  grep -E '^tb_jc_fp|rror' $(JC_FP_DIR)/sim_$$s.log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^tb_jc_fp: [1-9][0-9]* passed, 0 failed$$' $(JC_FP_DIR)/sim_$$s.log; then \
	    echo "test-jc_fp: FAILED on the simulator, seed $$s (exit $$rc)"; exit 1; \
	  fi; \
	done
