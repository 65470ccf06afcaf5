# Directed top-level tests of failed line reads met by runahead, fences and atomics, and of the
# error log under translation, on st1 and smt2

BUSERR_DIR := dv/tests/cases
BUSERR_BUILD = $(BUILD)/bus_errs
BUSERR_JOBS ?= 3
BUSERR_TIMEOUT ?= 1800
BUSERR_HART1_BOOT := 0x81000000
BUSERR_DEPS = $(CASES_DEPS) $(BUSERR_DIR)/priv_test.h $(BUSERR_DIR)/jc_mailbox.h

.SECONDEXPANSION:

# Programs, linked for hart 0 and hart 1. A variant names its source in BUSERR_SRC_name and its
# defines in BUSERR_CFLAGS_name.
BUSERR_SRC_errlog_va := errlog_sv39
BUSERR_SRC_errlog_pte_sfence := errlog_sv39
BUSERR_CFLAGS_errlog_pte_sfence := -DERRLOG_PTE -DERRLOG_SFENCE
BUSERR_SRC_errlog_pte_rewalk := errlog_sv39
BUSERR_CFLAGS_errlog_pte_rewalk := -DERRLOG_PTE
BUSERR_SRC_errlog_idle := errlog_sv39
BUSERR_CFLAGS_errlog_idle := -DERRLOG_IDLE
BUSERR_SRC_ra_err_younger_persist := ra_err_younger
BUSERR_CFLAGS_ra_err_younger_persist := -DYOUNGER_PERSIST
buserr_src = $(BUSERR_DIR)/$(or $(BUSERR_SRC_$(1)),$(1)).S

$(BUSERR_BUILD)/h0/%.elf: $$(call buserr_src,$$*) $$(BUSERR_DEPS)
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) $(BUSERR_CFLAGS_$*) -DJC_HART=0 \
	  -Wl,--defsym=jc_boot_address=0x80000000 -o $@ $(CASES_START) $<

$(BUSERR_BUILD)/h1/%.elf: $$(call buserr_src,$$*) $$(BUSERR_DEPS)
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) $(BUSERR_CFLAGS_$*) -DJC_HART=1 \
	  -Wl,--defsym=jc_boot_address=$(BUSERR_HART1_BOOT) -o $@ $(CASES_START) $<

buserr_h0 = $(BUSERR_BUILD)/h0/$(1).elf
buserr_h1 = $(BUSERR_BUILD)/h1/$(1).elf
buserr_pair = $(call buserr_h0,$(1)),$(2),+elf1=$(call buserr_h1,$(or $(3),$(1)))

# Every run: the interface's miss and hit latencies unless a case sets its own, and a stall limit
# that ends a hung run early
BUSERR_PLUSARGS := +memlat=300 +axi_l2_lat=14 +max_cycles=400000 +stall_cycles=20000

# Windows of the L2 model, each hart 64 KiB of its own: lines whose first read alone fails with
# SLVERR, lines whose every read fails with DECERR and with SLVERR, and the slow region of the
# blocking loads
BUSERR_ONCE := +axi_slverr_once_lo=80500000,+axi_slverr_once_hi=80520000
BUSERR_DECERR := +axi_decerr_lo=80540000,+axi_decerr_hi=80560000
BUSERR_SLVERR := +axi_slverr_lo=80560000,+axi_slverr_hi=80580000
BUSERR_SLOW := +axi_lat_lo=80580000,+axi_lat_hi=805a0000
BUSERR_BLOCK := +ra_block_pc_lo=addr:ra_block_loads,+ra_block_pc_hi=addr:ra_block_loads_end
BUSERR_BLOCK1 := +ra_block1_pc_lo=addr1:ra_block_loads,+ra_block1_pc_hi=addr1:ra_block_loads_end

# Younger loads miss a one-shot SLVERR line and a DECERR line while an older load blocks the
# head on a slow line, or in the persist runs an SLVERR line and a DECERR line that fail on every
# read. Runahead on with the filters off, and the failed reads end before the entry decision, in
# the period, or after the exit.
BUSERR_YOUNGER := +ra_ctrl=1,$(BUSERR_ONCE),$(BUSERR_DECERR),$(BUSERR_SLVERR),$(BUSERR_SLOW),$(BUSERR_BLOCK)
BUSERR_YOUNGER_BEFORE := +memlat=16,+axi_lat=500
BUSERR_YOUNGER_DURING := +memlat=150,+axi_lat=500
BUSERR_YOUNGER_AFTER := +memlat=500,+axi_lat=200

# The blocking loads' own lines fail once, at 40, 120 and 400 cycles after the address
# handshake, behind 0 to 24 divides. In the last run the fills take 3,000 cycles and the
# testbench clears RA_CTRL.EN in each period.
BUSERR_SWEEP := +ra_ctrl=1,+axi_slverr_once_lo=80580000,+axi_slverr_once_hi=805a0000,$(BUSERR_SLOW),$(BUSERR_BLOCK)
BUSERR_DISABLE := +axi_lat=3000,+ra_disable_mid=6,+ra_disable_gap=100

# The first load's fill fails 58 to 70 cycles after its address handshake, around the exit that
# the testbench's clear of RA_CTRL.EN causes and the refetch of the load
BUSERR_DISABLE_NEAR := +ra_disable_mid=1,+ra_disable_gap=20

# Loads behind FENCE RW,RW, each fence waiting for a store's fill, on lines that fail once
BUSERR_FENCE := +ra_ctrl=1,$(BUSERR_ONCE),$(BUSERR_BLOCK)

# LR, SC and AMOs on lines that fail once, and on every read with SLVERR and with DECERR
BUSERR_ATOMIC := $(BUSERR_ONCE),$(BUSERR_DECERR),$(BUSERR_SLVERR)

# Poisoned data words loaded in S mode under Sv39, armed by the program through the mailbox
BUSERR_POISON := +inj_mailbox=0200e000,+err_clear,+poison_ok

BUSERR_RA_CHECKS := @onoff

BUSERR_ST1_CASES = \
  errlog_va,$(call buserr_h0,errlog_va),51,$(BUSERR_POISON),@cover=cp_poison_trap_translated \
  errlog_pte_sfence,$(call buserr_h0,errlog_pte_sfence),52,$(BUSERR_POISON),@cover=cp_poison_data_after_walk \
  errlog_pte_rewalk,$(call buserr_h0,errlog_pte_rewalk),53,$(BUSERR_POISON),@cover=cp_poison_data_after_walk \
  ra_err_younger_before,$(call buserr_h0,ra_err_younger),54,$(BUSERR_YOUNGER),$(BUSERR_YOUNGER_BEFORE),$(BUSERR_RA_CHECKS) \
  ra_err_younger_during,$(call buserr_h0,ra_err_younger),55,$(BUSERR_YOUNGER),$(BUSERR_YOUNGER_DURING),$(BUSERR_RA_CHECKS) \
  ra_err_younger_after,$(call buserr_h0,ra_err_younger),56,$(BUSERR_YOUNGER),$(BUSERR_YOUNGER_AFTER),$(BUSERR_RA_CHECKS) \
  ra_err_younger_persist_before,$(call buserr_h0,ra_err_younger_persist),63,$(BUSERR_YOUNGER),$(BUSERR_YOUNGER_BEFORE),$(BUSERR_RA_CHECKS),@cover=cp_ra_err_fill_before_entry \
  ra_err_younger_persist_during,$(call buserr_h0,ra_err_younger_persist),64,$(BUSERR_YOUNGER),$(BUSERR_YOUNGER_DURING),$(BUSERR_RA_CHECKS),@cover=cp_ra_err_fill_in_period \
  ra_err_younger_persist_after,$(call buserr_h0,ra_err_younger_persist),65,$(BUSERR_YOUNGER),$(BUSERR_YOUNGER_AFTER),$(BUSERR_RA_CHECKS) \
  ra_err_sweep_40,$(call buserr_h0,ra_err_sweep),57,$(BUSERR_SWEEP),+axi_lat=40,+ra_block_periods_max=10,$(BUSERR_RA_CHECKS) \
  ra_err_sweep_120,$(call buserr_h0,ra_err_sweep),58,$(BUSERR_SWEEP),+axi_lat=120,+ra_block_periods_max=10,$(BUSERR_RA_CHECKS),@cover=cp_ra_exit_bus_err \
  ra_err_sweep_400,$(call buserr_h0,ra_err_sweep),59,$(BUSERR_SWEEP),+axi_lat=400,+ra_block_periods_max=10,$(BUSERR_RA_CHECKS),@cover=cp_ra_exit_bus_err \
  ra_err_sweep_disable,$(call buserr_h0,ra_err_sweep),60,$(BUSERR_SWEEP),$(BUSERR_DISABLE),+ra_block_periods_max=10,$(BUSERR_RA_CHECKS),@cover=cp_ra_exit_disable \
  ra_err_disable_near_58,$(call buserr_h0,ra_err_sweep),66,$(BUSERR_SWEEP),+axi_lat=58,$(BUSERR_DISABLE_NEAR),+ra_block_periods_max=10,$(BUSERR_RA_CHECKS) \
  ra_err_disable_near_62,$(call buserr_h0,ra_err_sweep),67,$(BUSERR_SWEEP),+axi_lat=62,$(BUSERR_DISABLE_NEAR),+ra_block_periods_max=10,$(BUSERR_RA_CHECKS) \
  ra_err_disable_near_66,$(call buserr_h0,ra_err_sweep),68,$(BUSERR_SWEEP),+axi_lat=66,$(BUSERR_DISABLE_NEAR),+ra_block_periods_max=10,$(BUSERR_RA_CHECKS) \
  ra_err_disable_near_70,$(call buserr_h0,ra_err_sweep),69,$(BUSERR_SWEEP),+axi_lat=70,$(BUSERR_DISABLE_NEAR),+ra_block_periods_max=10,$(BUSERR_RA_CHECKS) \
  ra_err_fence,$(call buserr_h0,ra_err_fence),61,$(BUSERR_FENCE),+ra_block_periods_max=4,$(BUSERR_RA_CHECKS) \
  atomic_bus_err,$(call buserr_h0,atomic_bus_err),62,$(BUSERR_ATOMIC),@cover=cp_bus_err_atomic

# On smt2 both harts run each program, except that in the error log cases hart 1 stays off data
# memory, so that the armed flips land in hart 0's lines
BUSERR_SMT2_CASES = \
  errlog_va_smt2,$(call buserr_pair,errlog_va,71,errlog_idle),$(BUSERR_POISON),@cover=cp_poison_trap_translated \
  errlog_pte_sfence_smt2,$(call buserr_pair,errlog_pte_sfence,72,errlog_idle),$(BUSERR_POISON),@cover=cp_poison_data_after_walk \
  errlog_pte_rewalk_smt2,$(call buserr_pair,errlog_pte_rewalk,73,errlog_idle),$(BUSERR_POISON),@cover=cp_poison_data_after_walk \
  ra_err_younger_before_smt2,$(call buserr_pair,ra_err_younger,74),$(BUSERR_YOUNGER),$(BUSERR_BLOCK1),$(BUSERR_YOUNGER_BEFORE),$(BUSERR_RA_CHECKS) \
  ra_err_younger_during_smt2,$(call buserr_pair,ra_err_younger,75),$(BUSERR_YOUNGER),$(BUSERR_BLOCK1),$(BUSERR_YOUNGER_DURING),$(BUSERR_RA_CHECKS) \
  ra_err_younger_after_smt2,$(call buserr_pair,ra_err_younger,76),$(BUSERR_YOUNGER),$(BUSERR_BLOCK1),$(BUSERR_YOUNGER_AFTER),$(BUSERR_RA_CHECKS) \
  ra_err_younger_persist_during_smt2,$(call buserr_pair,ra_err_younger_persist,83),$(BUSERR_YOUNGER),$(BUSERR_BLOCK1),$(BUSERR_YOUNGER_DURING),$(BUSERR_RA_CHECKS),@cover=cp_ra_err_fill_in_period \
  ra_err_sweep_40_smt2,$(call buserr_pair,ra_err_sweep,77),$(BUSERR_SWEEP),$(BUSERR_BLOCK1),+axi_lat=40,+ra_block_periods_max=20,$(BUSERR_RA_CHECKS) \
  ra_err_sweep_120_smt2,$(call buserr_pair,ra_err_sweep,78),$(BUSERR_SWEEP),$(BUSERR_BLOCK1),+axi_lat=120,+ra_block_periods_max=20,$(BUSERR_RA_CHECKS) \
  ra_err_sweep_400_smt2,$(call buserr_pair,ra_err_sweep,79),$(BUSERR_SWEEP),$(BUSERR_BLOCK1),+axi_lat=400,+ra_block_periods_max=20,$(BUSERR_RA_CHECKS) \
  ra_err_sweep_disable_smt2,$(call buserr_pair,ra_err_sweep,80),$(BUSERR_SWEEP),$(BUSERR_BLOCK1),$(BUSERR_DISABLE),+ra_block_periods_max=20,$(BUSERR_RA_CHECKS),@cover=cp_ra_exit_disable \
  ra_err_fence_smt2,$(call buserr_pair,ra_err_fence,81),$(BUSERR_FENCE),$(BUSERR_BLOCK1),+ra_block_periods_max=8,$(BUSERR_RA_CHECKS) \
  atomic_bus_err_smt2,$(call buserr_pair,atomic_bus_err,82),$(BUSERR_ATOMIC),@cover=cp_bus_err_atomic

# Runs that fail, each listed in the known issues
BUSERR_KNOWN ?=

buserr_elfs = $(sort $(foreach c,$(1),$(word 2,$(subst $(comma), ,$(c))) $(patsubst +elf1=%,%,$(filter +elf1=%,$(subst $(comma), ,$(c))))))

.PHONY: test-bus-errs bus-errs-runs bus-errs-smt2-runs

bus-errs-runs: core-model $$(call buserr_elfs,$$(BUSERR_ST1_CASES))
	@rm -rf $(BUSERR_BUILD)/st1
	@$(PYTHON) dv/scripts/ra_test.py --name test-bus-errs --bin $(CORE_BIN) --work $(BUSERR_BUILD)/st1 --jobs $(BUSERR_JOBS) \
	  --timeout $(BUSERR_TIMEOUT) --nm $(RISCV_PREFIX)nm $(addprefix --plusarg=,$(BUSERR_PLUSARGS)) \
	  $(addprefix --known=,$(BUSERR_KNOWN)) $(BUSERR_ST1_CASES); echo $$? > $(BUSERR_BUILD)/st1.status

bus-errs-smt2-runs: core-model-smt2 $$(call buserr_elfs,$$(BUSERR_SMT2_CASES))
	@rm -rf $(BUSERR_BUILD)/smt2
	@$(PYTHON) dv/scripts/ra_test.py --name test-bus-errs-smt2 --bin $(SMT2_BIN) --work $(BUSERR_BUILD)/smt2 --jobs $(BUSERR_JOBS) \
	  --timeout $(BUSERR_TIMEOUT) --nm $(RISCV_PREFIX)nm $(addprefix --plusarg=,$(BUSERR_PLUSARGS)) \
	  $(addprefix --known=,$(BUSERR_KNOWN)) $(BUSERR_SMT2_CASES); echo $$? > $(BUSERR_BUILD)/smt2.status

test-bus-errs: bus-errs-runs bus-errs-smt2-runs
	@test "$$(cat $(BUSERR_BUILD)/st1.status)" = 0 && test "$$(cat $(BUSERR_BUILD)/smt2.status)" = 0

TESTS += test-bus-errs
COVERAGE_RUNS += bus-errs-runs bus-errs-smt2-runs
COVERAGE_DATA += $(BUSERR_BUILD)/st1 $(BUSERR_BUILD)/smt2
