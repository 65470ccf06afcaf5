# Decode stage: RVC expander, decoder and instruction queues
# Both simulators start from a random state; the vectors are build products under $(BUILD)/fedec

UNITS += jc_fe_decode
HARTED_UNITS += jc_fe_decode
jc_fe_decode_FLIST := rtl/jc_fe/jc_fe_dec.f
TESTS += test-jc_fe_dec

FEDEC_BUILD := $(BUILD)/fedec
FEDEC_VECTORS := $(FEDEC_BUILD)/decode_vectors.hex
FEDEC_LIST := rtl/jc_fe/jc_fe_dec.f
FEDEC_TB := dv/units/jc_fe_dec/jc_fe_dec_tb_pkg.sv dv/sva/jc_fe_decode_checker.sv \
  dv/units/jc_fe_dec/jc_fe_decode_bench.sv dv/units/jc_fe_dec/tb_jc_fe_dec.sv

.PHONY: test-jc_fe_dec
test-jc_fe_dec:
	@mkdir -p $(FEDEC_BUILD)
	@echo "test-jc_fe_dec: vectors from the assembler and disassembler"
	@$(PYTHON) dv/units/jc_fe_dec/gen_decode_vectors.py --cases dv/tests/cases/decode \
	  --out $(FEDEC_BUILD) --seed $(SEED)
	@echo "test-jc_fe_dec: Verilator"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	  --x-assign unique --x-initial unique \
	  -F $(FEDEC_LIST) $(FEDEC_TB) --top-module tb_jc_fe_dec -CFLAGS -O1 --build-jobs 2 \
	  -Mdir $(FEDEC_BUILD)/obj_tb -o tb_jc_fe_dec > $(FEDEC_BUILD)/verilate.log 2>&1 \
	  || { tail -30 $(FEDEC_BUILD)/verilate.log; exit 1; }
	@$(call vlt_slim,$(FEDEC_BUILD)/obj_tb,tb_jc_fe_dec)
	@$(FEDEC_BUILD)/obj_tb/tb_jc_fe_dec +vectors=$(FEDEC_VECTORS) +seed=$(SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  > $(FEDEC_BUILD)/verilator.log 2>&1; status=$$?; grep '^tb_jc_fe_dec\|Assertion\|%Error' \
	  $(FEDEC_BUILD)/verilator.log | tail -40; [ $$status -eq 0 ]
	@grep -q '^tb_jc_fe_dec: [1-9][0-9]* passed, 0 failed' $(FEDEC_BUILD)/verilator.log
	@echo "test-jc_fe_dec: simulator"
	@$(POPPY_SIM) $(POPPY_RANDOM_STATE) -I rtl/include -F $(FEDEC_LIST) $(FEDEC_TB) \
	  --top tb_jc_fe_dec --seed $(SEED) +vectors=$(FEDEC_VECTORS) +seed=$(SEED) \
	  > $(FEDEC_BUILD)/sim.log 2>&1; status=$$?; \
	  grep '^tb_jc_fe_dec\|Assertion\|[Ee]rror' $(FEDEC_BUILD)/sim.log | tail -40; [ $$status -eq 0 ]
	@grep -q '^tb_jc_fe_dec: [1-9][0-9]* passed, 0 failed' $(FEDEC_BUILD)/sim.log
