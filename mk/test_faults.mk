# Directed top-level tests of runahead bus errors, translated bursts, poisoned PTEs, the line
# that POISON_TRAP names and reset between clock edges, on st1 and smt2

# The monitor of their cover points is bound inside jc_core in every top-level model. The
# model's rule is read before this file, so the monitor joins its prerequisites here.
TB_EXTRA += dv/tb/jc_fault_monitor.sv dv/tb/jc_wait_monitor.sv dv/tb/jc_walk_monitor.sv
$(TB_SIM_BIN): dv/tb/jc_fault_monitor.sv dv/tb/jc_wait_monitor.sv dv/tb/jc_walk_monitor.sv

FAULTS_DIR := dv/tests/cases
FAULTS_BUILD = $(BUILD)/faults
FAULTS_JOBS ?= 3
FAULTS_TIMEOUT ?= 1800
FAULTS_HART1_BOOT := 0x81000000
FAULTS_DEPS = $(CASES_DEPS) $(FAULTS_DIR)/priv_test.h $(FAULTS_DIR)/jc_mailbox.h

.SECONDEXPANSION:

# Programs, linked for hart 0 and hart 1. A variant names its source in FAULTS_SRC_name and its
# defines in FAULTS_CFLAGS_name.
FAULTS_SRC_ra_bus_err_once := ra_bus_err
FAULTS_CFLAGS_ra_bus_err_once := -DRA_ONCE
FAULTS_SRC_ra_bus_err_fence := ra_bus_err
FAULTS_CFLAGS_ra_bus_err_fence := -DRA_ONCE -DRA_FENCE
FAULTS_SRC_walk_poison_load := walk_poison
FAULTS_CFLAGS_walk_poison_load := -DWALK_LOAD
FAULTS_SRC_walk_poison_store := walk_poison
FAULTS_CFLAGS_walk_poison_store := -DWALK_STORE
FAULTS_SRC_walk_poison_fetch := walk_poison
FAULTS_CFLAGS_walk_poison_fetch := -DWALK_FETCH
FAULTS_SRC_walk_single := walk_poison
FAULTS_CFLAGS_walk_single := -DWALK_SINGLE
FAULTS_SRC_walk_idle := walk_poison
FAULTS_CFLAGS_walk_idle := -DWALK_IDLE
FAULTS_SRC_walk_poison_two_swap := walk_poison_two
FAULTS_CFLAGS_walk_poison_two_swap := -DWALK_SWAP
FAULTS_SRC_walk_poison_two_fetch := walk_poison_two
FAULTS_CFLAGS_walk_poison_two_fetch := -DWALK_FETCH_LOAD
FAULTS_SRC_walk_poison_two_store := walk_poison_two
FAULTS_CFLAGS_walk_poison_two_store := -DWALK_STORE_SECOND
FAULTS_SRC_walk_poison_harts_rev := walk_poison_harts
FAULTS_CFLAGS_walk_poison_harts_rev := -DSLOW_HART=1
FAULTS_SRC_poison_line_va := poison_line
FAULTS_SRC_poison_line_walk := poison_line
FAULTS_CFLAGS_poison_line_walk := -DLINE_WALK
FAULTS_SRC_sv39_store_burst_shift := sv39_store_burst
FAULTS_CFLAGS_sv39_store_burst_shift := -DLEAD_SHIFT=2
FAULTS_SRC_sv39_store_burst_long := sv39_store_burst
FAULTS_CFLAGS_sv39_store_burst_long := -DBURST=20 -DLEAD_SHIFT=1
faults_src = $(FAULTS_DIR)/$(or $(FAULTS_SRC_$(1)),$(1)).S

$(FAULTS_BUILD)/h0/%.elf: $$(call faults_src,$$*) $$(FAULTS_DEPS)
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) $(FAULTS_CFLAGS_$*) -DJC_HART=0 \
	  -Wl,--defsym=jc_boot_address=0x80000000 -o $@ $(CASES_START) $<

$(FAULTS_BUILD)/h1/%.elf: $$(call faults_src,$$*) $$(FAULTS_DEPS)
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) $(FAULTS_CFLAGS_$*) -DJC_HART=1 \
	  -Wl,--defsym=jc_boot_address=$(FAULTS_HART1_BOOT) -o $@ $(CASES_START) $<

faults_h0 = $(FAULTS_BUILD)/h0/$(1).elf
faults_h1 = $(FAULTS_BUILD)/h1/$(1).elf

# Every run: the miss and hit latencies of the interface's examples, and a stall limit that
# ends a hung run early
FAULTS_PLUSARGS := +memlat=300 +axi_l2_lat=14 +max_cycles=400000 +stall_cycles=20000

# Runahead and a load whose line read fails: with RA_CTRL of 1 and every read of two lines
# failing after 300 cycles, and at the reset values with only the first read of each line
# failing. Each runs with runahead on and off, the commit logs are compared, and at most one
# period may end at each blocking load.
FAULTS_ERR_LINES := lo=80400000,+axi_%_hi=80400100
faults_window = +axi_$(1)_$(subst %,$(1),$(FAULTS_ERR_LINES))
FAULTS_BLOCK := +ra_block_pc_lo=addr:ra_block_loads,+ra_block_pc_hi=addr:ra_block_loads_end
FAULTS_BLOCK1 := +ra_block1_pc_lo=addr1:ra_block_loads,+ra_block1_pc_hi=addr1:ra_block_loads_end
FAULTS_PERSIST := +ra_ctrl=1,$(call faults_window,slverr),$(call faults_window,lat),+axi_lat=300,$(FAULTS_BLOCK)
FAULTS_ONCE := $(call faults_window,slverr_once),$(FAULTS_BLOCK)
FAULTS_RA_CHECKS := @onoff,@cover=cp_ra_exit_bus_err

# The same loads behind a FENCE RW,RW each, with the filters off. The fence's commit flush may
# kill the load after its read was sent. The program takes either a fault or the data of a
# second read, and the commit logs with runahead on and off must match.
FAULTS_FENCE := +ra_ctrl=1,$(FAULTS_ONCE),@onoff

# A younger load waits on its own read, which fails during the period of a slow blocking load
# that reads without an error. The commit logs with runahead on and off are compared.
FAULTS_YOUNG := +axi_lat_lo=80410000,+axi_lat_hi=80410100,+axi_lat=600,+axi_slverr_once_lo=80420000,+axi_slverr_once_hi=80420100,$(FAULTS_BLOCK),@onoff,@cover=cp_ra_err_fill_detached

# Blocking loads on one-shot error lines, each line read at a fixed 300 cycles, with the filters
# off so that every load enters. RA_CTRL.EN of hart 0 is cleared 4 to 35 cycles before each fill
# of hart 0 is due and set again 20 cycles later, so the refetched load meets the failed fill at
# every distance. Hart 1 reads outside the fixed-latency window and ends its periods on its fills.
FAULTS_NEAR := +ra_ctrl=1,+axi_lat_lo=80430000,+axi_lat_hi=80430800,+axi_lat=300,+axi_slverr_once_lo=80430000,+axi_slverr_once_hi=80432000,+ra_disable_fill=4,+ra_disable_fill_n=32,+ra_disable_gap=20,$(FAULTS_BLOCK),@onoff,@cover=cp_ra_err_fill_after_exit

# Translated bursts of both harts with random back-invalidates at 5 per 1,000 cycles, which must
# fill the DTLB waiter table
FAULTS_BURST := +bi_rate=5

# Bursts of 18 or 20 stores to cold pages behind 11 to 14 committed stores that have not yet
# drained, with the back-invalidates above. A younger store must miss while an older one's
# waiter is parked.
FAULTS_STORE_BURST := $(FAULTS_BURST),@cover=cp_wait_refused_parked

# Poisoned and corrected PTEs, armed by the program through the mailbox
FAULTS_MAILBOX := +inj_mailbox=0200e000,+err_clear
FAULTS_POISON := $(FAULTS_MAILBOX),+poison_ok

# Each hart's walk reads its own poisoned PTE. The slow hart's load waits at the head for 1,500
# cycles on the line of slow_word, with runahead off so that no period re-runs the younger load,
# while the other hart's walk reads its poisoned PTE.
FAULTS_HARTS := $(FAULTS_POISON),+ra_ctrl=0,+axi_lat=1500
FAULTS_HARTS_SLOW0 := $(FAULTS_HARTS),+axi_lat_lo=addr:slow_word,+axi_lat_hi=addr:slow_end
FAULTS_HARTS_SLOW1 := $(FAULTS_HARTS),+axi_lat_lo=addr1:slow_word,+axi_lat_hi=addr1:slow_end

# Three resets between edges with an APB read ending and err_irq_o high, raised by an I/O store
# into a write error window
FAULTS_HOLD := +reset_hold=3,+axi_ready_in_reset,+axi_wr_slverr_lo=02010000,+axi_wr_slverr_hi=02011000,+err_irq_ok

FAULTS_ST1_CASES = \
  ra_bus_err_persist,$(call faults_h0,ra_bus_err),1,$(FAULTS_PERSIST),+ra_block_periods_max=2,$(FAULTS_RA_CHECKS) \
  ra_bus_err_once,$(call faults_h0,ra_bus_err_once),2,$(FAULTS_ONCE),+ra_block_periods_max=2,$(FAULTS_RA_CHECKS) \
  ra_bus_err_fence,$(call faults_h0,ra_bus_err_fence),2,$(FAULTS_FENCE),+ra_block_periods_max=2 \
  ra_bus_err_young,$(call faults_h0,ra_bus_err_young),21,$(FAULTS_YOUNG),+ra_block_periods_max=1 \
  ra_bus_err_near,$(call faults_h0,ra_bus_err_near),22,$(FAULTS_NEAR),+ra_block_periods_max=32 \
  sv39_burst,$(call faults_h0,sv39_burst),3,$(FAULTS_BURST),@cover=cp_two_walks,@cover=cp_dtlb_no_waiter \
  sv39_store_burst,$(call faults_h0,sv39_store_burst),41,$(FAULTS_STORE_BURST) \
  sv39_store_burst_shift,$(call faults_h0,sv39_store_burst_shift),32,$(FAULTS_STORE_BURST) \
  sv39_store_burst_long,$(call faults_h0,sv39_store_burst_long),43,$(FAULTS_STORE_BURST) \
  walk_poison_load,$(call faults_h0,walk_poison_load),4,$(FAULTS_POISON),@cover=cp_walk_poison_load \
  walk_poison_store,$(call faults_h0,walk_poison_store),5,$(FAULTS_POISON),@cover=cp_walk_poison_store \
  walk_poison_fetch,$(call faults_h0,walk_poison_fetch),6,$(FAULTS_POISON),@cover=cp_walk_poison_fetch \
  walk_single,$(call faults_h0,walk_single),7,$(FAULTS_MAILBOX),@cover=cp_ecc_single \
  poison_line_va,$(call faults_h0,poison_line_va),9,$(FAULTS_POISON) \
  poison_line_walk,$(call faults_h0,poison_line_walk),10,$(FAULTS_POISON) \
  walk_poison_two,$(call faults_h0,walk_poison_two),25,$(FAULTS_POISON),@cover=cp_walk_poison_two \
  walk_poison_two_swap,$(call faults_h0,walk_poison_two_swap),26,$(FAULTS_POISON),@cover=cp_walk_poison_two \
  walk_poison_two_fetch,$(call faults_h0,walk_poison_two_fetch),29,$(FAULTS_POISON),@cover=cp_walk_poison_two \
  walk_poison_two_store,$(call faults_h0,walk_poison_two_store),31,$(FAULTS_POISON),@cover=cp_walk_poison_two \
  reset_hold,$(call faults_h0,reset_hold),8,$(FAULTS_HOLD),@cover=cp_reset_hold_apb_irq

# On smt2 both harts run each program, except that hart 1 stays off data memory beside the
# poisoned PTE, so that the armed flip lands in hart 0's table. In walk_poison_harts each hart
# poisons its own PTE in turn, the other reading only I/O meanwhile.
FAULTS_SMT2_CASES = \
  ra_bus_err_persist_smt2,$(call faults_h0,ra_bus_err),11,+elf1=$(call faults_h1,ra_bus_err),$(FAULTS_PERSIST),$(FAULTS_BLOCK1),+ra_block_periods_max=4,$(FAULTS_RA_CHECKS) \
  ra_bus_err_once_smt2,$(call faults_h0,ra_bus_err_once),12,+elf1=$(call faults_h1,ra_bus_err_once),$(FAULTS_ONCE),$(FAULTS_BLOCK1),+ra_block_periods_max=4,$(FAULTS_RA_CHECKS) \
  ra_bus_err_fence_smt2,$(call faults_h0,ra_bus_err_fence),12,+elf1=$(call faults_h1,ra_bus_err_fence),$(FAULTS_FENCE),$(FAULTS_BLOCK1),+ra_block_periods_max=4 \
  ra_bus_err_young_smt2,$(call faults_h0,ra_bus_err_young),23,+elf1=$(call faults_h1,ra_bus_err_young),$(FAULTS_YOUNG),$(FAULTS_BLOCK1),+ra_block_periods_max=2 \
  ra_bus_err_near_smt2,$(call faults_h0,ra_bus_err_near),24,+elf1=$(call faults_h1,ra_bus_err_near),$(FAULTS_NEAR),$(FAULTS_BLOCK1),+ra_block_periods_max=64 \
  sv39_burst_smt2,$(call faults_h0,sv39_burst),13,+elf1=$(call faults_h1,sv39_burst),$(FAULTS_BURST),@cover=cp_walks_two_harts,@cover=cp_dtlb_no_waiter \
  sv39_burst_smt2_seed14,$(call faults_h0,sv39_burst),14,+elf1=$(call faults_h1,sv39_burst),$(FAULTS_BURST),@cover=cp_bi_walks_two_harts,@cover=cp_dtlb_no_waiter \
  sv39_store_burst_smt2,$(call faults_h0,sv39_store_burst),41,+elf1=$(call faults_h1,sv39_store_burst),$(FAULTS_STORE_BURST) \
  sv39_store_burst_shift_smt2,$(call faults_h0,sv39_store_burst_shift),32,+elf1=$(call faults_h1,sv39_store_burst_shift),$(FAULTS_STORE_BURST) \
  sv39_store_burst_long_smt2,$(call faults_h0,sv39_store_burst_long),43,+elf1=$(call faults_h1,sv39_store_burst_long),$(FAULTS_STORE_BURST) \
  walk_poison_load_smt2,$(call faults_h0,walk_poison_load),15,+elf1=$(call faults_h1,walk_idle),$(FAULTS_POISON),@cover=cp_walk_poison_load \
  walk_poison_fetch_smt2,$(call faults_h0,walk_poison_fetch),16,+elf1=$(call faults_h1,walk_idle),$(FAULTS_POISON),@cover=cp_walk_poison_fetch \
  poison_line_va_smt2,$(call faults_h0,poison_line_va),18,+elf1=$(call faults_h1,walk_idle),$(FAULTS_POISON) \
  poison_line_walk_smt2,$(call faults_h0,poison_line_walk),19,+elf1=$(call faults_h1,walk_idle),$(FAULTS_POISON) \
  walk_poison_two_smt2,$(call faults_h0,walk_poison_two),27,+elf1=$(call faults_h1,walk_idle),$(FAULTS_POISON),@cover=cp_walk_poison_two \
  walk_poison_two_swap_smt2,$(call faults_h0,walk_poison_two_swap),28,+elf1=$(call faults_h1,walk_idle),$(FAULTS_POISON),@cover=cp_walk_poison_two \
  walk_poison_two_fetch_smt2,$(call faults_h0,walk_poison_two_fetch),30,+elf1=$(call faults_h1,walk_idle),$(FAULTS_POISON),@cover=cp_walk_poison_two \
  walk_poison_two_store_smt2,$(call faults_h0,walk_poison_two_store),33,+elf1=$(call faults_h1,walk_idle),$(FAULTS_POISON),@cover=cp_walk_poison_two \
  walk_poison_harts_smt2,$(call faults_h0,walk_poison_harts),35,+elf1=$(call faults_h1,walk_poison_harts),$(FAULTS_HARTS_SLOW0),@cover=cp_walk_poison_harts_h1 \
  walk_poison_harts_rev_smt2,$(call faults_h0,walk_poison_harts_rev),36,+elf1=$(call faults_h1,walk_poison_harts_rev),$(FAULTS_HARTS_SLOW1),@cover=cp_walk_poison_harts_h0 \
  reset_hold_smt2,$(call faults_h0,reset_hold),17,+elf1=$(call faults_h1,reset_hold),$(FAULTS_HOLD),@cover=cp_reset_hold_apb_irq

# Runs that fail, each listed in the known issues
FAULTS_KNOWN ?=

faults_elfs = $(sort $(foreach c,$(1),$(word 2,$(subst $(comma), ,$(c))) $(patsubst +elf1=%,%,$(filter +elf1=%,$(subst $(comma), ,$(c))))))

.PHONY: test-faults faults-runs faults-smt2-runs

faults-runs: core-model $$(call faults_elfs,$$(FAULTS_ST1_CASES))
	@rm -rf $(FAULTS_BUILD)/st1
	@$(PYTHON) dv/scripts/ra_test.py --name test-faults --bin $(CORE_BIN) --work $(FAULTS_BUILD)/st1 --jobs $(FAULTS_JOBS) \
	  --timeout $(FAULTS_TIMEOUT) --nm $(RISCV_PREFIX)nm $(addprefix --plusarg=,$(FAULTS_PLUSARGS)) \
	  $(addprefix --known=,$(FAULTS_KNOWN)) $(FAULTS_ST1_CASES); echo $$? > $(FAULTS_BUILD)/st1.status

faults-smt2-runs: core-model-smt2 $$(call faults_elfs,$$(FAULTS_SMT2_CASES))
	@rm -rf $(FAULTS_BUILD)/smt2
	@$(PYTHON) dv/scripts/ra_test.py --name test-faults-smt2 --bin $(SMT2_BIN) --work $(FAULTS_BUILD)/smt2 --jobs $(FAULTS_JOBS) \
	  --timeout $(FAULTS_TIMEOUT) --nm $(RISCV_PREFIX)nm $(addprefix --plusarg=,$(FAULTS_PLUSARGS)) \
	  $(addprefix --known=,$(FAULTS_KNOWN)) $(FAULTS_SMT2_CASES); echo $$? > $(FAULTS_BUILD)/smt2.status

test-faults: faults-runs faults-smt2-runs
	@test "$$(cat $(FAULTS_BUILD)/st1.status)" = 0 && test "$$(cat $(FAULTS_BUILD)/smt2.status)" = 0

TESTS += test-faults
COVERAGE_RUNS += faults-runs faults-smt2-runs
COVERAGE_DATA += $(FAULTS_BUILD)/st1 $(FAULTS_BUILD)/smt2

