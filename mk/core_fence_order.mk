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



# Fence isolation on smt2: hart 1 times FENCE, FENCE RW,RW, FENCE.I, SFENCE.VMA and a satp
# write while hart 0 waits, then while hart 0 stores to cold lines of two L1D sets (st), stores,
# fences and raises a flag each round (mp, mp18 on 18 lines), or still waits (idle, the control).
# Hart 0's lines are read in FISO_FILL cycles (lat), or their reads wait behind write-backs whose
# B the L2 holds for FISO_WB_HOLD cycles (wb). A median or a longest wait that grows by more than
# FISO_BOUND fails the program. FENCE.I writes back every dirty line, hart 0's among them, into a
# buffer that the held B responses keep full, so wb runs hart 1 without it (see the verification
# plan, Fence isolation between harts).
FISO_BUILD = $(BUILD)/fence_iso
FISO_FILL := 1500
FISO_BOUND := 300
FISO_WB_HOLD := 6000
FISO_IRQ_BOUND := 400
FISO_IRQ_PULSES := 96
FISO_HART0 := st: mp:-DFISO_MP mp18:-DFISO_MP,-DFISO_DATA_LINES=18 idle:-DFISO_IDLE
FISO_HART1 := all:-DFISO_BOUND_KINDS=0x1f nofi18:-DFISO_NO_FENCE_I,-DFISO_BOUND_KINDS=0x1b,-DFISO_DATA_LINES=18 \
  irq:-DFISO_IRQ,-DFISO_BOUND_KINDS=0,-DFISO_IRQ_PULSES=$(FISO_IRQ_PULSES)
fiso_elf = $(FISO_BUILD)/hart$(2)/fence_iso_$(1).elf

$(foreach v,$(FISO_HART0),$(eval \
$(call fiso_elf,$(word 1,$(subst :, ,$(v))),0): $(FO_SRC)/fence_iso.c $$$$(CASES_DEPS) ; \
	@mkdir -p $$(@D) && $$(call smt_link,0) $(subst $(comma), ,$(word 2,$(subst :, ,$(v)))) -o $$@ $$(CASES_START) $$<))
$(foreach v,$(FISO_HART1),$(eval \
$(call fiso_elf,$(word 1,$(subst :, ,$(v))),1): $(FO_SRC)/fence_iso.c $$$$(CASES_DEPS) ; \
	@mkdir -p $$(@D) && $$(call smt_link,1) -DFISO_BOUND=$(FISO_BOUND) $(subst $(comma), ,$(word 2,$(subst \
	  :, ,$(v)))) -o $$@ $$(CASES_START) $$<))

FISO_ELFS = $(foreach v,st mp mp18 idle,$(call fiso_elf,$(v),0)) $(foreach v,all nofi18 irq,$(call fiso_elf,$(v),1))

# Every run prints the medians and longest waits that hart 1 stores to the report window, and
# counts the fences of hart 1 that met a read of a line that hart 0 stored to (cp_fence_iso_*)
FISO_ARGS := +fiso,+fiso_hart=1,+fiso_report_lo=0200e000,+fiso_report_hi=0200e100,+memlat=100,+bi_rate=0
FISO_LAT := +axi_lat_lo=82010000,+axi_lat_hi=82020000,+axi_lat=$(FISO_FILL)
FISO_WB := +axi_b_hold_lo=82010000,+axi_b_hold_hi=82020000,+axi_b_hold=$(FISO_WB_HOLD)
FISO_MET := +fiso_expect_kinds=1f,+fiso_expect_met=5
FISO_IRQ := +mtimecmp1=4e20,+mtip_width=600,+mtip_period=2347,+fiso_irq_bound=$(FISO_IRQ_BOUND),+fiso_expect_irq=$(FISO_IRQ_PULSES)
fiso_case = $(1),$(call fiso_elf,$(2),0),$(3),+elf1=$(call fiso_elf,$(4),1),$(FISO_ARGS),$(5)
FISO_CASES = $(call fiso_case,iso_lat_st,st,1,all,$(FISO_LAT)$(comma)$(FISO_MET)) \
  $(call fiso_case,iso_lat_mp,mp,2,all,$(FISO_LAT)$(comma)$(FISO_MET)) \
  $(call fiso_case,iso_wb_mp,mp18,3,nofi18,$(FISO_WB)) \
  $(call fiso_case,iso_irq_st,st,4,irq,$(FISO_LAT)$(comma)$(FISO_IRQ)) \
  $(call fiso_case,iso_lat_idle,idle,5,all,$(FISO_LAT))

# Fences of hart 1 while hart 0's store misses hold all 16 MSHRs. Hart 1 runs 24 rounds of a
# store to its own held line, the fence and 12 addi, first with hart 0 spinning on an I/O flag,
# then once hart 0's stores to 64 cold lines of the slow region have 16 reads open, or a
# count that no longer grows, which an I/O word of the L2 model gives (+axi_lat_count). Other reads take 10 cycles. The longest
# wait of the fence beside the misses may exceed the longest with hart 0 spinning by
# FMSHR_BOUND, and by FMSHR_BOUND_FENCE_I for FENCE.I, which also writes back the lines that
# hart 0's first fills make dirty (see the verification plan, Fences beside a full set of
# MSHRs). Each kind is NAME:KIND:TRACE_KIND_MASK:BOUND.
FMSHR_BOUND := 50
FMSHR_BOUND_FENCE_I := 150
FMSHR_KINDS := fence_rw:1:2:$(FMSHR_BOUND) fence_i:2:4:$(FMSHR_BOUND_FENCE_I) sfence:3:8:$(FMSHR_BOUND)
fmshr_name = $(word 1,$(subst :, ,$(1)))
fmshr_elf = $(FISO_BUILD)/hart$(2)/fence_mshr_$(1).elf

$(call fmshr_elf,stores,0): $(FO_SRC)/fence_mshr.S $$(CASES_DEPS)
	@mkdir -p $(@D) && $(call smt_link,0) -o $@ $(CASES_START) $<
$(foreach k,$(FMSHR_KINDS),$(eval \
$(call fmshr_elf,$(call fmshr_name,$(k)),1): $(FO_SRC)/fence_mshr.S $$$$(CASES_DEPS) ; \
	@mkdir -p $$(@D) && $$(call smt_link,1) -DKIND=$(word 2,$(subst :, ,$(k))) -o $$@ $$(CASES_START) $$<))

FISO_ELFS += $(call fmshr_elf,stores,0) $(foreach k,$(FMSHR_KINDS),$(call fmshr_elf,$(call fmshr_name,$(k)),1))

FMSHR_ARGS := +fiso,+fiso_hart=1,+memlat=10,+axi_l2_lat=10,+axi_io_lat=10,+bi_rate=0,+axi_lat_lo=8a000000 \
  +axi_lat_hi=8a100000,+axi_lat=$(FISO_FILL),+axi_lat_count=0200c040,+fiso_expect_met=24,+fiso_expect_clear=24
fmshr_case = mshr_$(call fmshr_name,$(1)),$(call fmshr_elf,stores,0),$(2),+elf1=$(call fmshr_elf,$(call \
  fmshr_name,$(1)),1),$(subst $(space),$(comma),$(FMSHR_ARGS)),+fiso_expect_kinds=$(word 3,$(subst :, ,$(1))),+fiso_wait_bound=$(word \
  4,$(subst :, ,$(1)))
FISO_CASES += $(call fmshr_case,$(word 1,$(FMSHR_KINDS)),6) $(call fmshr_case,$(word 2,$(FMSHR_KINDS)),7) \
  $(call fmshr_case,$(word 3,$(FMSHR_KINDS)),8)

# Runs that fail on a fault of the core, named in the known issues. None fails now.
FISO_KNOWN ?=

COVERAGE_RUNS += fence-iso-runs
COVERAGE_DATA += $(FISO_BUILD)/smt2

.PHONY: fence-iso-runs fence-iso-programs
fence-iso-programs: $$(FISO_ELFS)

fence-iso-runs: core-model-smt2 $$(FISO_ELFS)
	@rm -rf $(FISO_BUILD)/smt2
	@$(PYTHON) dv/scripts/core_test.py --name test-fence-order-iso --bin $(SMT2_BIN) --work $(FISO_BUILD)/smt2 \
	  --jobs $(CORE_JOBS) --timeout $(CORE_TIMEOUT) --plusarg=+max_cycles=1000000 $(addprefix --known=,$(FISO_KNOWN)) \
	  $(FISO_CASES); echo $$? > $(FISO_BUILD)/status.smt2

test-fence-order: fence-order-runs fence-order-smt2-runs fence-iso-runs
	@test "$$(cat $(FO_BUILD)/status.st1)" = 0 && test "$$(cat $(FO_BUILD)/status.smt2)" = 0 && \
	  test "$$(cat $(FISO_BUILD)/status.smt2)" = 0
