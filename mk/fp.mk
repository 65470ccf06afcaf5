# F and D programs on the core: the directed FP programs, sgemm and the FP random seeds on st1,
# and pairs of them on smt2, each hart checked commit by commit by the reference model

FP_CORE_BUILD = $(BUILD)/core_fp
FP_CORE_PROGRAMS = $(CASES_FP) $(CASES_FP_KERNELS)
FP_CORE_SEEDS ?= 1 2 3 4
FP_CORE_SEEDS_FULL := 1 2 3 4 5 6 7 8
FP_CORE_TRACE = +trace_log=$(FP_CORE_BUILD)/logs/$(1).trace

# fp_irq runs under the interrupt pulses of irq_load
FP_CORE_ARGS_fp_irq := +irq_rate=400 +irq_width=60 +irq_mask=7 +mtimecmp0=3000 +mtip_width=50 +mtip_period=2500

# Each st1 case keeps its commit log, which goes to Spike afterwards, all but two: fp_fma_rate
# stores cycle counts and fp_irq takes interrupts, both of which differ from Spike's by design
fp_core_args = $(call FP_CORE_TRACE,$(1))$(if $(FP_CORE_ARGS_$(1)),$(comma)$(subst $(space),$(comma),$(FP_CORE_ARGS_$(1))))
FP_CORE_CASES = $(foreach n,$(FP_CORE_PROGRAMS),$(n),$(CASES_BUILD)/hart0/$(n).elf,1,$(call fp_core_args,$(n))) \
  $(foreach s,$(FP_CORE_SEEDS),randfp$(s),$(RANDPROG_BUILD)/fp_seed$(s).elf,$(s),$(call FP_CORE_TRACE,randfp$(s))) \
  $(foreach n,$(FP_MODE_PROGRAMS),$(n),$(FP_CORE_BUILD)/$(n).elf,1,$(call fp_core_args,$(n)))

# FP in S and U mode under Sv39, and FP loads and stores to I/O space. fp_io's I/O values come
# from the L2 model, so its commit log does not go to Spike.
FP_MODE_PROGRAMS := fp_priv fp_io
$(FP_CORE_BUILD)/fp_%.elf: dv/tests/cases/fp_%.S $$(CASES_DEPS) dv/tests/cases/priv_test.h
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CASES_FP_ARCH) $(CASES_CFLAGS) -DJC_HART=0 -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart0) \
	  -o $@ $(CASES_START) $<

# FP loads of shared data, judged by the RVWMO checker: message passing with FSD, FLD and FLW
FP_LITMUS_ITERS ?= 40
FP_LITMUS_ELF = $(FP_CORE_BUILD)/litmus/hart$(1)/litmus_fp.elf
$(FP_CORE_BUILD)/litmus/hart%/litmus_fp.elf: dv/tests/cases/litmus_fp.S $$(CASES_DEPS) dv/tests/cases/litmus.h
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CASES_FP_ARCH) $(CASES_CFLAGS) -DJC_HART=$* -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart$*) \
	  -DLITMUS_ITERS=$(FP_LITMUS_ITERS) -o $@ $(CASES_START) $<
FP_CORE_COSIM = $(filter-out fp_fma_rate$(comma)% fp_irq$(comma)% fp_io$(comma)%,$(FP_CORE_CASES))
FP_CORE_ELFS = $(foreach n,$(FP_CORE_PROGRAMS),$(CASES_BUILD)/hart0/$(n).elf) $(RANDFP_ELFS) \
  $(foreach n,$(FP_MODE_PROGRAMS),$(FP_CORE_BUILD)/$(n).elf)

# FP random programs are also linked at hart 1's boot address
$(SMT2_RAND_BUILD)/fp_seed%.elf: $$(RANDPROG_BUILD)/fp_seed%.S $$(CASES_DEPS)
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CASES_FP_ARCH) $(CASES_CFLAGS) -DJC_HART=1 -Wl,--defsym=jc_boot_address=$(SMT2_HART1_BOOT) \
	  -o $@ $(CASES_START) $<

# Pairs as HART0+HART1:SEED. FP programs run beside each other, beside random FP programs and
# beside integer kernels.
FP_SMT2_PAIRS_FULL := fp_arith+fp_convert:1 fp_spec+fp_mem:2 fp_csr+fp_misc:3 randfp1+randfp2:4 randfp3+listwalk:5 \
  sgemm+randfp4:6 fp_fma_rate+compute:7 hashprobe+randfp5:8 fplist+fp_stlf:9 fpstream+randfp6:10
FP_SMT2_PAIRS ?= fp_arith+fp_convert:1 fp_spec+fp_mem:2 fp_csr+fp_misc:3 randfp1+randfp2:4 fplist+fp_stlf:9
fp_smt2_elf = $(if $(filter randfp%,$(1)),$(if $(filter 0,$(2)),$(RANDPROG_BUILD),$(SMT2_RAND_BUILD))/fp_seed$(patsubst \
  randfp%,%,$(1)).elf,$(CASES_BUILD)/hart$(2)/$(1).elf)
FP_SMT2_CASES = $(foreach pair,$(FP_SMT2_PAIRS),smt2-$(call smt2_name,$(pair)),$(call fp_smt2_elf,$(call \
  smt2_hart,$(pair),1),0),$(call smt2_seed,$(pair)),+elf1=$(call fp_smt2_elf,$(call smt2_hart,$(pair),2),1)) \
  smt2-litmus_fp,$(call FP_LITMUS_ELF,0),1,+elf1=$(call FP_LITMUS_ELF,1)
FP_SMT2_ELFS = $(foreach pair,$(FP_SMT2_PAIRS),$(call fp_smt2_elf,$(call smt2_hart,$(pair),1),0) $(call \
  fp_smt2_elf,$(call smt2_hart,$(pair),2),1)) $(call FP_LITMUS_ELF,0) $(call FP_LITMUS_ELF,1)

# The smt2 pairs with a kernel on each hart run longest
FP_CORE_TIMEOUT ?= 1800

# Runs that fail on known core faults, each with its reason in the known issues
FP_CORE_KNOWN ?=
FP_SMT2_KNOWN ?=

TESTS += test-core-fp
COVERAGE_RUNS += core-fp-runs
COVERAGE_DATA += $(FP_CORE_BUILD)/logs $(FP_CORE_BUILD)/smt2

.PHONY: test-core-fp core-fp-runs core-fp-st1 core-fp-smt2

# st1 runs, then each pass's commit log against Spike
core-fp-st1: core-model $$(FP_CORE_ELFS)
	@rm -rf $(FP_CORE_BUILD)/logs
	@mkdir -p $(FP_CORE_BUILD)/logs
	@status=0; \
	$(PYTHON) dv/scripts/core_test.py --name test-core-fp --bin $(CORE_BIN) --work $(FP_CORE_BUILD)/logs \
	  --jobs $(CORE_JOBS) --timeout $(FP_CORE_TIMEOUT) $(addprefix --plusarg=,$(CORE_PLUSARGS)) \
	  $(addprefix --known=,$(FP_CORE_KNOWN)) $(FP_CORE_CASES) || status=1; \
	passed=0; failed=0; known=0; \
	for case in $(FP_CORE_COSIM); do \
	  name=$${case%%,*}; elf=$$(echo $$case | cut -d, -f2); \
	  if $(PYTHON) dv/scripts/cosim.py --spike $(SPIKE) --program $$elf --log $(FP_CORE_BUILD)/logs/$$name.trace \
	      > $(FP_CORE_BUILD)/logs/$$name.cosim.log 2>&1; then \
	    passed=$$((passed + 1)); \
	  elif echo " $(FP_CORE_KNOWN) " | grep -q " $$name "; then \
	    known=$$((known + 1)); echo "test-core-fp: $$name against Spike: FAIL (known issue of its run)"; \
	  else \
	    failed=$$((failed + 1)); echo "test-core-fp: $$name against Spike: FAIL"; \
	    tail -3 $(FP_CORE_BUILD)/logs/$$name.cosim.log | sed 's/^/    /'; \
	  fi; \
	done; \
	echo "test-core-fp: Spike comparison: $$passed passed, $$failed failed, $$known failed with a known run"; \
	test $$failed -eq 0 || status=1; \
	addr=$$($(RISCV_PREFIX)nm $(CASES_BUILD)/hart0/fp_fma_rate.elf | awk '$$3 == "fp_rate_cycles" {print $$1}'); \
	for part in 0:dependent 8:independent; do \
	  at=$$(printf %016x $$((0x$$addr + $${part%%:*}))); \
	  value=$$(grep -o "mem 0x$$at 0x[0-9a-f]*" $(FP_CORE_BUILD)/logs/fp_fma_rate.trace 2>/dev/null | tail -1 | \
	    awk '{print $$3}'); \
	  if [ -n "$$value" ]; then value=$$((value)); else value="an unrecorded number of"; fi; \
	  echo "test-core-fp: fp_fma_rate: 256 $${part#*:} FMAs in $$value cycles"; \
	done; \
	echo $$status > $(FP_CORE_BUILD)/status.st1

core-fp-smt2: core-model-smt2 $$(FP_SMT2_ELFS)
	@rm -rf $(FP_CORE_BUILD)/smt2
	@mkdir -p $(FP_CORE_BUILD)/smt2
	@$(PYTHON) dv/scripts/core_test.py --name test-core-fp --bin $(SMT2_BIN) --work $(FP_CORE_BUILD)/smt2 \
	  --jobs $(CORE_JOBS) --timeout $(FP_CORE_TIMEOUT) $(addprefix --plusarg=,$(CORE_PLUSARGS)) \
	  $(addprefix --known=,$(FP_SMT2_KNOWN)) $(FP_SMT2_CASES); \
	  echo $$? > $(FP_CORE_BUILD)/status.smt2

core-fp-runs: core-fp-st1 core-fp-smt2

test-core-fp: core-fp-runs
	@test "$$(cat $(FP_CORE_BUILD)/status.st1)" = 0 && test "$$(cat $(FP_CORE_BUILD)/status.smt2)" = 0
