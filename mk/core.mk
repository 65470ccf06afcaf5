# Top-level tests of jc_core

TESTS += test-core

CORE_VARIANT := st1
empty :=
space := $(empty) $(empty)
comma := ,
CORE_BUILD = $(BUILD)/core
CORE_JOBS ?= 2
CORE_TIMEOUT ?= 900
CORE_BIN = $(TB_BUILD)/$(CORE_VARIANT)/obj/Vtb

# Random backpressure on every channel, out-of-order responses, random back-invalidates and the watchdog
CORE_MEMLAT ?= 100
CORE_PLUSARGS := +memlat=$(CORE_MEMLAT) +axi_bp=20 +axi_jitter=40 +bi_rate=2 +bi_max_open=4 \
  +max_cycles=3000000 +stall_cycles=20000

# Every RV64IMC program of the team on hart 0 and the random programs, each on its own seed
CORE_PROGRAMS = $(CASES_RUN)
CORE_RAND_SEEDS = $(RANDPROG_SEEDS)
CORE_CASES = $(foreach i,$(shell seq 1 $(words $(CORE_PROGRAMS))),$(word $(i),$(CORE_PROGRAMS)),$(CASES_BUILD)/hart0/$(word $(i),$(CORE_PROGRAMS)).elf,$(i)) \
  $(foreach s,$(CORE_RAND_SEEDS),rand$(s),$(RANDPROG_BUILD)/seed$(s).elf,$(s))

# Reset in mid-traffic and accesses in the first cycle after it
CORE_RESET_PLUSARGS := +reset_traffic +axi_ready_in_reset +bi_rate=60 +reset_traffic_from=100
CORE_RESET_CASES = reset-rand1,$(RANDPROG_BUILD)/seed1.elf,101,$(subst $(space),$(comma),$(CORE_RESET_PLUSARGS)) \
  reset-listwalk,$(CASES_BUILD)/hart0/listwalk.elf,103,$(subst $(space),$(comma),$(CORE_RESET_PLUSARGS))

# Cases that fail today on known core faults, each listed in the known issues: MRET leaves
# mstatus.MPP at M (csr and the random programs), and the trace PC of a fetch above bit 39 in
# bare mode (traps)
CORE_KNOWN ?= csr traps rand1 rand2 rand4 rand6 rand7 rand8 rand10 rand11 rand13 rand14 \
  rand15 rand16 rand17 rand18 reset-rand1

CORE_ELFS = $(foreach n,$(CORE_PROGRAMS),$(CASES_BUILD)/hart0/$(n).elf) $(RANDPROG_ELFS)

.PHONY: test-core core-model core-runs
.SECONDEXPANSION:

# The st1 model that every top-level run of st1 shares. The reference model library is built
# here first, so that parallel targets never build it twice at once.
core-model: tb-need-dpi
	@$(MAKE) --no-print-directory VARIANT=$(CORE_VARIANT) tb-build

# The runs, once per make call; test-core and coverage read their results
core-runs: core-model $$(CORE_ELFS)
	@rm -rf $(CORE_BUILD)/logs
	@$(PYTHON) dv/scripts/core_test.py --name test-core --bin $(CORE_BIN) --work $(CORE_BUILD)/logs \
	  --jobs $(CORE_JOBS) --timeout $(CORE_TIMEOUT) $(addprefix --plusarg=,$(CORE_PLUSARGS)) \
	  $(addprefix --known=,$(CORE_KNOWN)) $(CORE_CASES) $(CORE_RESET_CASES); \
	  echo $$? > $(CORE_BUILD)/status

test-core: core-runs
	@test "$$(cat $(CORE_BUILD)/status)" = 0
