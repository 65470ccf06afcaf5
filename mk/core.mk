# Top-level tests of jc_core

TESTS += test-core

CORE_VARIANT := st1
empty :=
space := $(empty) $(empty)
comma := ,
CORE_BUILD = $(BUILD)/core
CORE_JOBS ?= 2
CORE_TIMEOUT ?= 1800
CORE_BIN = $(TB_BUILD)/$(CORE_VARIANT)/obj/Vtb

# Random backpressure on every channel, out-of-order responses, random back-invalidates and the watchdog
CORE_MEMLAT ?= 100
CORE_PLUSARGS := +memlat=$(CORE_MEMLAT) +axi_bp=20 +axi_jitter=40 +bi_rate=2 +bi_max_open=4 \
  +max_cycles=3000000 +stall_cycles=20000

# Every RV64IMC program of the team on hart 0, and the random programs, each on its own seed.
# make test runs the first seeds, make test-full every seed of the generator. The FP kernels run
# in test-core-fp with the same traffic, so only make test-full runs them here as well.
CORE_PROGRAMS ?= $(CASES_RUN)
CORE_PROGRAMS_FULL = $(CASES_RUN) $(CASES_FP_KERNELS)
CORE_RAND_SEEDS ?= 1 2 3 4 5 6 7 8
CORE_RANDPRIV_SEEDS ?= 1 2 3 4 5
CORE_CASES = $(foreach i,$(shell seq 1 $(words $(CORE_PROGRAMS))),$(word $(i),$(CORE_PROGRAMS)),$(CASES_BUILD)/hart0/$(word $(i),$(CORE_PROGRAMS)).elf,$(i)) \
  $(foreach s,$(CORE_RAND_SEEDS),rand$(s),$(RANDPROG_BUILD)/seed$(s).elf,$(s))

# Privilege programs and random programs in S and U mode. priv_deleg needs MTIP pending from the start.
CORE_PRIV_ARGS_priv_deleg := +mtimecmp0=0
CORE_PRIV_CASES = $(foreach n,$(PRIV_PROGRAMS),$(n),$(CASES_BUILD)/hart0/$(n).elf,1$(if \
  $(CORE_PRIV_ARGS_$(n)),$(comma)$(CORE_PRIV_ARGS_$(n)))) \
  $(foreach s,$(CORE_RANDPRIV_SEEDS),randpriv$(s),$(RANDPROG_BUILD)/priv_seed$(s).elf,$(s))

# Reset in mid-traffic and accesses in the first cycle after it
CORE_RESET_PLUSARGS := +reset_traffic +axi_ready_in_reset +bi_rate=60 +reset_traffic_from=100
CORE_RESET_CASES = reset-rand1,$(RANDPROG_BUILD)/seed1.elf,101,$(subst $(space),$(comma),$(CORE_RESET_PLUSARGS)) \
  reset-listwalk,$(CASES_BUILD)/hart0/listwalk.elf,103,$(subst $(space),$(comma),$(CORE_RESET_PLUSARGS))

# Cases that fail today on known core faults, each listed in the known issues. None fails now.
CORE_KNOWN ?=

CORE_ELFS = $(foreach n,$(CORE_PROGRAMS),$(CASES_BUILD)/hart0/$(n).elf) $(RANDPROG_ELFS) $(PRIV_ELFS) $(RANDPRIV_ELFS)

.PHONY: test-core core-model core-runs
.SECONDEXPANSION:

# The st1 model that every top-level run of st1 shares. The reference model library is built
# here first, so that parallel targets never build it twice at once. The model waits on the
# library's file, not on the phony check, because make -j puts a target whose phony
# prerequisite is still running behind every other target, and this build is the longest.
core-model: $$(TB_DPI_LIB)
	@$(MAKE) --no-print-directory VARIANT=$(CORE_VARIANT) tb-build

# The runs, once per make call; test-core and coverage read their results
core-runs: core-model $$(CORE_ELFS)
	@rm -rf $(CORE_BUILD)/logs
	@$(PYTHON) dv/scripts/core_test.py --name test-core --bin $(CORE_BIN) --work $(CORE_BUILD)/logs \
	  --jobs $(CORE_JOBS) --timeout $(CORE_TIMEOUT) $(addprefix --plusarg=,$(CORE_PLUSARGS)) \
	  $(addprefix --known=,$(CORE_KNOWN)) $(CORE_CASES) $(CORE_PRIV_CASES) $(CORE_RESET_CASES); \
	  echo $$? > $(CORE_BUILD)/status

test-core: core-runs
	@test "$$(cat $(CORE_BUILD)/status)" = 0

# Two-hart runs on smt2: one program per hart, each hart checked commit by commit by its own
# reference model, with the backpressure and back-invalidates of test-core
TESTS += test-core-smt2
COVERAGE_RUNS += core-smt2-runs
COVERAGE_DATA += $(SMT2_BUILD)/logs

SMT2_BIN = $(TB_BUILD)/smt2/obj/Vtb
SMT2_BUILD = $(BUILD)/core_smt2
SMT2_RAND_BUILD = $(SMT2_BUILD)/rand
SMT2_HART1_BOOT := 0x81000000

# Random programs are also linked at hart 1's boot address. The make files of the reference
# model come later, so its names are expanded in the second pass.
$(SMT2_RAND_BUILD)/seed%.elf: $$(RANDPROG_BUILD)/seed%.S $$(CASES_DEPS)
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) -DJC_HART=1 -Wl,--defsym=jc_boot_address=$(SMT2_HART1_BOOT) \
	  -o $@ $(CASES_START) $<

smt2_team = $(CASES_BUILD)/hart$(2)/$(1).elf
smt2_rand = $(if $(filter 0,$(2)),$(RANDPROG_BUILD),$(SMT2_RAND_BUILD))/seed$(1).elf
smt2_srand = $(SMT_SHARED_BUILD)/hart$(2)/seed$(1).elf
smt2_elf = $(if $(filter srand%,$(1)),$(call smt2_srand,$(patsubst srand%,%,$(1)),$(2)),$(if $(filter \
  rand%,$(1)),$(call smt2_rand,$(patsubst rand%,%,$(1)),$(2)),$(call smt2_team,$(1),$(2))))

# Pairs as HART0+HART1:SEED, the longest first. Every team program runs once, the hash-probe
# and compute pair of the SMT target among them, and random programs run against each other
# and beside kernels. The srand programs share a region, whose loads the RVWMO checker judges.
SMT2_PAIRS ?= hashprobe+compute:1 rand5+listwalk:8 intkernel+rand3:7 rv64m+rv64i_alu:2 rv64a+rv64i_mem:3 \
  rv64i_branch+rv64c:4 io+misc:5 csr+traps:6 rand9+rand12:9 rand19+rand20:10 srand1+srand2:11 srand3+srand4:12 \
  srand5+srand6:13
smt2_name = $(subst +,-,$(word 1,$(subst :, ,$(1))))
smt2_hart = $(word $(2),$(subst +, ,$(word 1,$(subst :, ,$(1)))))
smt2_seed = $(word 2,$(subst :, ,$(1)))
SMT2_CASES = $(foreach pair,$(SMT2_PAIRS),$(call smt2_name,$(pair)),$(call smt2_elf,$(call \
  smt2_hart,$(pair),1),0),$(call smt2_seed,$(pair)),+elf1=$(call smt2_elf,$(call smt2_hart,$(pair),2),1))
SMT2_ELFS = $(foreach pair,$(SMT2_PAIRS),$(call smt2_elf,$(call smt2_hart,$(pair),1),0) $(call \
  smt2_elf,$(call smt2_hart,$(pair),2),1))

# Pairs that fail today on known core faults, each listed in the known issues. None fails now.
SMT2_KNOWN ?=

.PHONY: test-core-smt2 core-model-smt2 core-smt2-runs

core-model-smt2: $$(TB_DPI_LIB)
	@$(MAKE) --no-print-directory VARIANT=smt2 tb-build

core-smt2-runs: core-model-smt2 $$(SMT2_ELFS)
	@rm -rf $(SMT2_BUILD)/logs
	@$(PYTHON) dv/scripts/core_test.py --name test-core-smt2 --bin $(SMT2_BIN) --work $(SMT2_BUILD)/logs \
	  --jobs $(CORE_JOBS) --timeout $(CORE_TIMEOUT) $(addprefix --plusarg=,$(CORE_PLUSARGS)) \
	  $(addprefix --known=,$(SMT2_KNOWN)) $(SMT2_CASES); \
	  echo $$? > $(SMT2_BUILD)/status

test-core-smt2: core-smt2-runs
	@test "$$(cat $(SMT2_BUILD)/status)" = 0
