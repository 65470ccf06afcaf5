# Fence latency of hart 1 while a store of hart 0 waits for a slow line, on smt2

FI_BUILD = $(BUILD)/fence_hold
FI_SRC := dv/tests/cases

# What hart 1 times: FENCE, FENCE.I, SFENCE.VMA and a satp write while hart 0 waits in a FENCE,
# and FENCE.I while hart 0 waits in a load (clean)
FI_KINDS := fence:1 fence_i:2 sfence:3 satp:4 clean:5
FI_NAMES := $(foreach k,$(FI_KINDS),$(word 1,$(subst :, ,$(k))))
FI_SLOW_LINE := 80700000
fi_link = $(RISCV_PREFIX)gcc $(CD_CFLAGS) -UJC_HART -DJC_HART=$(1) \
  -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart$(1)) -Wl,--section-start=.slow=0x$(FI_SLOW_LINE)

$(foreach k,$(FI_KINDS),$(eval \
$(FI_BUILD)/hart%/fence_hold_$(word 1,$(subst :, ,$(k))).elf: $(FI_SRC)/fence_hold.S $$$$(CD_DEPS) ; \
	@mkdir -p $$(@D) && $$(call fi_link,$$*) -DKIND=$(word 2,$(subst :, ,$(k))) -o $$@ $$(CD_START) $$<))

FI_ELFS = $(foreach h,0 1,$(foreach n,$(FI_NAMES),$(FI_BUILD)/hart$(h)/fence_hold_$(n).elf))

# Reads of hart 0's line take 1,500 cycles, with no back-invalidate and no backpressure, so
# that hart 1's bound of 100 cycles is far below the wait
FI_ARGS := +memlat=100,+bi_rate=0,+axi_lat_lo=$(FI_SLOW_LINE),+axi_lat_hi=80700040,+axi_lat=1500
fi_elf = $(FI_BUILD)/hart$(2)/fence_hold_$(1).elf
FI_CASES = $(foreach n,$(FI_NAMES),fence_hold_$(n),$(call fi_elf,$(n),0),1,+elf1=$(call fi_elf,$(n),1),$(FI_ARGS))

# FENCE.I of hart 0 over code that hart 1 wrote to a cold line C, fenced with FENCE W,W and
# flagged. The L2 holds the B of a write-back for FR_HOLD cycles and takes one write at a
# time, so that a write-back in C's set stays unsent and C's install waits past the FENCE.I.
FR_HOLD := 6000
FR_CODE := 8090fc00
FR_ARGS := +memlat=100,+bi_rate=0,+ra_ctrl=0,+axi_max_wr=1,+axi_b_hold_lo=80900400,+axi_b_hold_hi=80900440,+axi_b_hold=$(FR_HOLD)
$(FI_BUILD)/hart%/fencei_remote.elf: $(FI_SRC)/fencei_remote.S $$(CD_DEPS)
	@mkdir -p $(@D) && $(RISCV_PREFIX)gcc $(CD_CFLAGS) -UJC_HART -DJC_HART=$* \
	  -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart$*) -Wl,--section-start=.code=0x$(FR_CODE) -o $@ $(CD_START) $<
FI_ELFS += $(FI_BUILD)/hart0/fencei_remote.elf $(FI_BUILD)/hart1/fencei_remote.elf
FI_CASES += fencei_remote,$(FI_BUILD)/hart0/fencei_remote.elf,1,+elf1=$(FI_BUILD)/hart1/fencei_remote.elf,$(FR_ARGS)

# Runs that fail on a fault of the core, named in the known issues. None fails now.
FI_KNOWN ?=

TESTS += test-fence-hold
COVERAGE_RUNS += fence-hold-runs
COVERAGE_DATA += $(FI_BUILD)/smt2

.PHONY: test-fence-hold fence-hold-runs fence-hold-programs
fence-hold-programs: $$(FI_ELFS)

fence-hold-runs: core-model-smt2 $$(FI_ELFS)
	@rm -rf $(FI_BUILD)/smt2
	@$(PYTHON) dv/scripts/core_test.py --name test-fence-hold --bin $(SMT2_BIN) --work $(FI_BUILD)/smt2 \
	  --jobs $(CORE_JOBS) --timeout $(CORE_TIMEOUT) --plusarg=+max_cycles=200000 \
	  $(addprefix --known=,$(FI_KNOWN)) $(FI_CASES); echo $$? > $(FI_BUILD)/status

test-fence-hold: fence-hold-runs
	@test "$$(cat $(FI_BUILD)/status)" = 0
