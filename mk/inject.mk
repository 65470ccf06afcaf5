# Error injection through ERR_INJ on the st1 model

INJECT_BUILD = $(BUILD)/inject
INJECT_COUNT ?= 14
INJECT_JOBS ?= $(CORE_JOBS)
INJECT_TIMEOUT ?= $(CORE_TIMEOUT)

# Programs that fill the caches, and programs that write satp for the TLB targets, because a
# program in bare mode never writes a TLB. The names of the reference model's make file are
# expanded in the second pass.
INJECT_PROGRAMS ?= rv64i_alu rv64i_branch rv64i_mem rv64m rv64a rv64c misc intkernel listwalk compute
INJECT_RAND_SEEDS ?= 3 5 9
INJECT_TLB_PROGRAMS ?= priv_sv39
INJECT_RANDPRIV_SEEDS ?= 3 4 5 7

INJECT_CACHE_ARGS = $(foreach n,$(INJECT_PROGRAMS),--program=$(n)=$(CASES_BUILD)/hart0/$(n).elf) \
  $(foreach s,$(INJECT_RAND_SEEDS),--program=rand$(s)=$(RANDPROG_BUILD)/seed$(s).elf)
INJECT_TLB_ARGS = $(foreach n,$(INJECT_TLB_PROGRAMS),--tlb-program=$(n)=$(CASES_BUILD)/hart0/$(n).elf) \
  $(foreach s,$(INJECT_RANDPRIV_SEEDS),--tlb-program=randpriv$(s)=$(RANDPROG_BUILD)/priv_seed$(s).elf)
INJECT_ELFS = $(foreach n,$(INJECT_PROGRAMS) $(INJECT_TLB_PROGRAMS),$(CASES_BUILD)/hart0/$(n).elf) \
  $(foreach s,$(INJECT_RAND_SEEDS),$(RANDPROG_BUILD)/seed$(s).elf) \
  $(foreach s,$(INJECT_RANDPRIV_SEEDS),$(RANDPROG_BUILD)/priv_seed$(s).elf)

.PHONY: inject
.SECONDEXPANSION:

# One run per injection drawn from SEED, with the traffic of test-core
inject: core-model $$(INJECT_ELFS)
	@rm -rf $(INJECT_BUILD)
	@$(PYTHON) dv/scripts/inject.py --seed $(SEED) --count $(INJECT_COUNT) --bin $(CORE_BIN) \
	  --work $(INJECT_BUILD) --jobs $(INJECT_JOBS) --timeout $(INJECT_TIMEOUT) \
	  $(addprefix --plusarg=,$(CORE_PLUSARGS)) $(INJECT_CACHE_ARGS) $(INJECT_TLB_ARGS)
