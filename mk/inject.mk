# Error injection through ERR_INJ on the st1 model, at random points of each run

INJECT_BUILD = $(BUILD)/inject
INJECT_COUNT ?= 17
INJECT_ATTEMPTS ?= 3
INJECT_JOBS ?= $(CORE_JOBS)
INJECT_TIMEOUT ?= $(CORE_TIMEOUT)

# Programs that fetch new code throughout, the three L1D streams of inj_stream, and programs that
# fill the TLBs throughout for the TLB targets. The names of the reference model's make file are expanded in
# the second pass.
INJECT_CACHE_PROGRAMS ?= rv64i_alu rv64i_branch rv64i_mem rv64m rv64a rv64c misc
INJECT_RAND_SEEDS ?= 3 5 9
INJECT_TLB_PROGRAMS ?= priv_sv39 priv_itlb
INJECT_MEM_TLB_PROGRAMS ?= mmu_pages hart0/mmu_thrash

INJECT_ARGS = $(foreach n,$(INJECT_CACHE_PROGRAMS),--cache=$(n)=$(CASES_BUILD)/hart0/$(n).elf) \
  $(foreach s,$(INJECT_RAND_SEEDS),--cache=rand$(s)=$(RANDPROG_BUILD)/seed$(s).elf) \
  --consume=inj_consume=$(MEM_BUILD)/inj_consume.elf --writeback=inj_writeback=$(MEM_BUILD)/inj_writeback.elf \
  --read=inj_read=$(MEM_BUILD)/inj_read.elf \
  $(foreach n,$(INJECT_TLB_PROGRAMS),--tlb=$(n)=$(CASES_BUILD)/hart0/$(n).elf) \
  $(foreach n,$(INJECT_MEM_TLB_PROGRAMS),--tlb=$(notdir $(n))=$(MEM_BUILD)/$(n).elf)
INJECT_ELFS = $(foreach n,$(INJECT_CACHE_PROGRAMS) $(INJECT_TLB_PROGRAMS),$(CASES_BUILD)/hart0/$(n).elf) \
  $(foreach s,$(INJECT_RAND_SEEDS),$(RANDPROG_BUILD)/seed$(s).elf) \
  $(foreach n,$(INJECT_MEM_TLB_PROGRAMS),$(MEM_BUILD)/$(n).elf) \
  $(MEM_BUILD)/inj_consume.elf $(MEM_BUILD)/inj_writeback.elf $(MEM_BUILD)/inj_read.elf

inject_run = $(PYTHON) dv/scripts/inject.py --seed $(1) --count $(2) --bin $(CORE_BIN) --work $(3) $(4) \
  --jobs $(INJECT_JOBS) --timeout $(INJECT_TIMEOUT) --attempts $(INJECT_ATTEMPTS) --spike $(SPIKE) \
  $(addprefix --plusarg=,$(CORE_PLUSARGS)) $(INJECT_ARGS)

.PHONY: inject test-inject
.SECONDEXPANSION:

# One run per injection drawn from SEED, armed again at another point until it lands
inject: core-model $$(INJECT_ELFS)
	@rm -rf $(INJECT_BUILD)
	@$(call inject_run,$(SEED),$(INJECT_COUNT),$(INJECT_BUILD))

# A short fixed-seed set for make test: L1D data double flips consumed and written back, an L1D
# tag double flip in a dirty line, and a single flip in the L1I data
TEST_INJECT_SEED ?= 1
TEST_INJECT_KINDS ?= 9,10,5,2
TEST_INJECT_COUNT ?= 4
TESTS += test-inject
COVERAGE_RUNS += test-inject
COVERAGE_DATA += $(INJECT_BUILD)-short

test-inject: core-model $$(INJECT_ELFS)
	@rm -rf $(INJECT_BUILD)-short
	@$(call inject_run,$(TEST_INJECT_SEED),$(TEST_INJECT_COUNT),$(INJECT_BUILD)-short,--kinds $(TEST_INJECT_KINDS))
