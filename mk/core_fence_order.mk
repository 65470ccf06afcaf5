# Order of a store before a later I/O store: the L2's ownership of the store's line at the mark

FO_BUILD = $(BUILD)/fence_order
FO_SRC := dv/tests/cases

# The store's line of each hart, its value and the hart's mark word
FO_LINE_hart0 := 80600000
FO_LINE_hart1 := 80600040
FO_VALUE_hart0 := 5a5a00005a5a0000
FO_VALUE_hart1 := 5a5a00005a5a0001
FO_MARK_hart0 := 0200f000
FO_MARK_hart1 := 0200f008
FO_ORDERS := w_o:1 iorw:2 tso:3 amoswap_rl:4 sc_rl:5
FO_NAMES := $(foreach o,$(FO_ORDERS),$(word 1,$(subst :, ,$(o))))
fo_link = $(RISCV_PREFIX)gcc $(CD_CFLAGS) -UJC_HART -DJC_HART=$(1) \
  -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart$(1)) -Wl,--section-start=.taken=0x$(FO_LINE_hart$(1))

$(foreach o,$(FO_ORDERS),$(eval \
$(FO_BUILD)/hart%/fence_order_$(word 1,$(subst :, ,$(o))).elf: $(FO_SRC)/fence_order.S $$$$(CD_DEPS) ; \
	@mkdir -p $$(@D) && $$(call fo_link,$$*) -DORDER=$(word 2,$(subst :, ,$(o))) -o $$@ $$(CD_START) $$<))

FO_ELFS = $(foreach h,0 1,$(foreach n,$(FO_NAMES),$(FO_BUILD)/hart$(h)/fence_order_$(n).elf))

# The check of each hart: the store's word, its value and the mark window
fo_check = +fence_check$(1)=$(shell printf '%x' $$((0x$(FO_LINE_hart$(1)) + 8))):$(FO_VALUE_hart$(1)):$(FO_MARK_hart$(1)):$(shell \
  printf '%x' $$((0x$(FO_MARK_hart$(1)) + 8)))

# Two ways for the store's read to be open when the ordering instruction waits: the L2 takes
# the line back in the cycle after each of its first 40 reads, with a 400-cycle miss (bi), or
# answers reads of the lines only after 1,500 cycles, with no back-invalidate (lat). The read
# counts of the bi runs are left to make test-bi-progress, so their bound is set above 41.
FO_BI_ARGS := +memlat=400,+bi_rate=0,+bi_read_count=40,+bi_read_bound=100
fo_bi_hart = +bi_read_line$(1)=$(FO_LINE_hart$(1)),+bi_read_mark$(1)=$(FO_MARK_hart$(1)),$(call fo_check,$(1))
FO_LAT_ARGS := +memlat=100,+bi_rate=0,+axi_lat_lo=$(FO_LINE_hart0),+axi_lat_hi=80600080,+axi_lat=1500
fo_elf = $(FO_BUILD)/hart$(2)/fence_order_$(1).elf
fo_case = $(1)_$(2),$(call fo_elf,$(1),0),1,$(if $(filter bi,$(2)),$(FO_BI_ARGS)$(comma)$(call \
  fo_bi_hart,0),$(FO_LAT_ARGS)$(comma)$(call fo_check,0))
fo_smt2 = $(call fo_case,$(1),$(2)),+elf1=$(call fo_elf,$(1),1),$(if $(filter bi,$(2)),$(call \
  fo_bi_hart,1),$(call fo_check,1))
FO_CASES = $(foreach n,$(FO_NAMES),$(call fo_case,$(n),bi) $(call fo_case,$(n),lat))
FO_SMT2_CASES = $(foreach n,$(FO_NAMES),$(call fo_smt2,$(n),bi) $(call fo_smt2,$(n),lat))

# Runs that fail on a fault of the core, named in the known issues. None fails now.
FO_KNOWN ?=
FO_SMT2_KNOWN ?=

TESTS += test-fence-order
COVERAGE_RUNS += fence-order-runs fence-order-smt2-runs
COVERAGE_DATA += $(FO_BUILD)/st1 $(FO_BUILD)/smt2

.PHONY: test-fence-order fence-order-runs fence-order-smt2-runs fence-order-programs
fence-order-programs: $$(FO_ELFS)

fo_run = $(PYTHON) dv/scripts/core_test.py --name test-fence-order-$(1) --bin $(2) --work $(FO_BUILD)/$(1) \
  --jobs $(CORE_JOBS) --timeout $(CORE_TIMEOUT) --plusarg=+max_cycles=200000 $(addprefix --known=,$(3)) $(4)

fence-order-runs: core-model $$(FO_ELFS)
	@rm -rf $(FO_BUILD)/st1
	@$(call fo_run,st1,$(CORE_BIN),$(FO_KNOWN),$(FO_CASES)); echo $$? > $(FO_BUILD)/status.st1

fence-order-smt2-runs: core-model-smt2 $$(FO_ELFS)
	@rm -rf $(FO_BUILD)/smt2
	@$(call fo_run,smt2,$(SMT2_BIN),$(FO_SMT2_KNOWN),$(FO_SMT2_CASES)); echo $$? > $(FO_BUILD)/status.smt2

test-fence-order: fence-order-runs fence-order-smt2-runs
	@test "$$(cat $(FO_BUILD)/status.st1)" = 0 && test "$$(cat $(FO_BUILD)/status.smt2)" = 0
