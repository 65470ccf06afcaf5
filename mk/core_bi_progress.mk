# Back-invalidates that meet a fill or a waiting access: load order and forward progress, on st1 and smt2

BIP_BUILD = $(BUILD)/bi_progress
BIP_SRC := dv/tests/cases

# Cover points of back-invalidates that meet a waiting access, bound in every top-level build
TB_EXTRA += dv/sva/jc_bi_wait_cover_checker.sv dv/sva/jc_bi_wait_cover_bind.sv

# The taken line of each hart lies in a section of its own, the mark is an I/O word per hart
BIP_TAKEN_hart0 := 80600000
BIP_TAKEN_hart1 := 81600000
BIP_MARK_hart0 := 0200f000
BIP_MARK_hart1 := 0200f008
BIP_KINDS := store:1 amo:2 lrsc:3 fetch:4 walk:5
bip_link = $(RISCV_PREFIX)gcc $(CD_CFLAGS) -UJC_HART -DJC_HART=$(1) \
  -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart$(1)) -Wl,--section-start=.taken=0x$(BIP_TAKEN_hart$(1))

$(BIP_BUILD)/hart%/bi_fill_order.elf: $(BIP_SRC)/bi_fill_order.S $$(CD_DEPS)
	@mkdir -p $(@D)
	$(call bip_link,$*) -o $@ $(CD_START) $<

$(foreach k,$(BIP_KINDS),$(eval \
$(BIP_BUILD)/hart%/bi_progress_$(word 1,$(subst :, ,$(k))).elf: $(BIP_SRC)/bi_progress.S $$$$(CD_DEPS) ; \
	@mkdir -p $$(@D) && $$(call bip_link,$$*) -DACCESS=$(word 2,$(subst :, ,$(k))) -o $$@ $$(CD_START) $$<))

# Load order: the L2 answers in 10 to 30 cycles and takes the line back a random 1 to N cycles
# after each fill, writing a new version into it at the response. The sweep of the delay runs
# on st1, and its first range on smt2, where each hart loops on a line of its own.
BIP_FILL_ARGS := +memlat=10,+axi_l2_lat=10,+axi_jitter=20,+bi_rate=0
bip_fill_elf = $(BIP_BUILD)/hart$(1)/bi_fill_order.elf
bip_fill_case = fill_d$(2)_$(3),$(call bip_fill_elf,0),$(1),$(BIP_FILL_ARGS),+bi_fill_line0=$(BIP_TAKEN_hart0),+bi_fill_delay_min=$(2),+bi_fill_delay_max=$(3)
BIP_FILL_CASES = $(call bip_fill_case,1,1,12) $(call bip_fill_case,2,8,11) $(call bip_fill_case,3,1,96)
BIP_FILL_SMT2_CASES = $(call bip_fill_case,1,1,12),+elf1=$(call bip_fill_elf,1),+bi_fill_line1=$(BIP_TAKEN_hart1)

# Forward progress: the L2 takes the line back in the cycle after it accepts each of the first
# 40 reads of it, and each access must complete within two reads of its line (BIP_BOUND). The
# store is done at the first write-back of its line, the others at their mark.
BIP_BOUND ?= 2
BIP_READ_ARGS := +memlat=100,+bi_rate=0,+bi_read_count=40,+bi_read_bound=$(BIP_BOUND)
bip_line = $(if $(filter walk,$(1)),$(shell printf '%x' $$((0x$(BIP_TAKEN_hart$(2)) + 0x2000))),$(BIP_TAKEN_hart$(2)))
bip_read_hart = +bi_read_line$(2)=$(call bip_line,$(1),$(2)),+bi_read_mark$(2)=$(BIP_MARK_hart$(2))
bip_read_case = $(1),$(BIP_BUILD)/hart0/bi_progress_$(1).elf,1,$(BIP_READ_ARGS),$(call bip_read_hart,$(1),0)$(if \
  $(filter store,$(1)),$(comma)+bi_read_at_wb)
BIP_NAMES := $(foreach k,$(BIP_KINDS),$(word 1,$(subst :, ,$(k))))

# store_fence runs the store program with the count at the mark, which must follow the last
# read of the line, because a FENCE orders the store before the I/O write of the mark
bip_fence_case = store_fence,$(BIP_BUILD)/hart0/bi_progress_store.elf,1,$(BIP_READ_ARGS),$(call \
  bip_read_hart,store,0),+bi_read_mark_last
BIP_READ_CASES = $(foreach n,$(BIP_NAMES),$(call bip_read_case,$(n))) $(bip_fence_case)
BIP_READ_SMT2_CASES = $(foreach n,$(BIP_NAMES),$(call bip_read_case,$(n)),+elf1=$(BIP_BUILD)/hart1/bi_progress_$(n).elf,$(call \
  bip_read_hart,$(n),1)) $(bip_fence_case),+elf1=$(BIP_BUILD)/hart1/bi_progress_store.elf,$(call bip_read_hart,store,1)

BIP_ELFS = $(foreach h,0 1,$(call bip_fill_elf,$(h)) $(foreach n,$(BIP_NAMES),$(BIP_BUILD)/hart$(h)/bi_progress_$(n).elf))

# Runs that fail on faults of the core, each named in the known issues. The fill runs fail
# because a back-invalidate that meets a filled line not yet installed leaves the loads that
# the fill served unmarked, so a younger load keeps the older version. The other runs fail
# because a committed store, an AMO, an LR/SC loop, a fetch and a walk read their line again
# after each back-invalidate and complete only after the 41st read. store_fence fails because a
# store that waits in an MSHR counts as drained, so the mark after the FENCE goes out first.
BIP_KNOWN ?= fill_d1_12 fill_d8_11 fill_d1_96 store amo lrsc fetch walk store_fence
BIP_SMT2_KNOWN ?= fill_d1_12 store amo lrsc fetch walk store_fence

# Cover points that only these runs hit, listed while the runs fail
BIP_COVER_KNOWN := cp_bi_fill_served cp_bi_store_wait cp_bi_amo_wait cp_bi_lrsc_wait cp_bi_walk_wait

TESTS += test-bi-progress
COVERAGE_RUNS += bi-progress-runs bi-progress-smt2-runs
COVERAGE_DATA += $(BIP_BUILD)/st1 $(BIP_BUILD)/smt2

.PHONY: test-bi-progress bi-progress-runs bi-progress-smt2-runs bi-progress-programs
bi-progress-programs: $$(BIP_ELFS)

bip_run = $(PYTHON) dv/scripts/core_test.py --name test-bi-progress-$(1) --bin $(2) --work $(BIP_BUILD)/$(1) \
  --jobs $(CORE_JOBS) --timeout $(CORE_TIMEOUT) --plusarg=+max_cycles=400000 $(addprefix --known=,$(3)) $(4)

bi-progress-runs: core-model $$(BIP_ELFS)
	@rm -rf $(BIP_BUILD)/st1
	@$(call bip_run,st1,$(CORE_BIN),$(BIP_KNOWN),$(BIP_FILL_CASES) $(BIP_READ_CASES)); \
	  echo $$? > $(BIP_BUILD)/status.st1

bi-progress-smt2-runs: core-model-smt2 $$(BIP_ELFS)
	@rm -rf $(BIP_BUILD)/smt2
	@$(call bip_run,smt2,$(SMT2_BIN),$(BIP_SMT2_KNOWN),$(BIP_FILL_SMT2_CASES) $(BIP_READ_SMT2_CASES)); \
	  echo $$? > $(BIP_BUILD)/status.smt2

test-bi-progress: bi-progress-runs bi-progress-smt2-runs
	@test "$$(cat $(BIP_BUILD)/status.st1)" = 0 && test "$$(cat $(BIP_BUILD)/status.smt2)" = 0
