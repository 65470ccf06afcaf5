# Memory system, MMU and error tests of jc_core on the st1 model

MEM_BUILD = $(BUILD)/mem_tests

# Cover points of the memory system, bound in every top-level build
TB_EXTRA += dv/sva/jc_mem_cover_checker.sv dv/sva/jc_mem_cover_bind.sv
MEM_RUN_DIR = $(MEM_BUILD)/run
MEM_MAILBOX := 0200e000
MEM_INJ_DEPS := $(CD_DEPS) $(CD_DIR)/jc_mailbox.h

# Programs built from one source with a define each: NAME:SOURCE:DEFINE
MEM_VARIANTS := inj_consume:inj_stream:INJ_CONSUME inj_writeback:inj_stream:INJ_WRITEBACK \
  inj_read:inj_stream:INJ_READ inj_l1d_tag_single:inj_l1d_tag:TAG_SINGLE \
  inj_l1d_tag_double_dirty:inj_l1d_tag:TAG_DOUBLE_DIRTY inj_l1d_tag_double_clean:inj_l1d_tag:TAG_DOUBLE_CLEAN \
  bi_fill_replay_lr:bi_fill_replay:FILL_LR
MEM_PROGRAMS := inj_poison wb_after_wb bi_order bi_fill_replay l2_exclusive bus_err_write bus_err_walk sfence_pte mmu_pages \
  inj_l1d_data_clean inj_ra_poison ra_io
# Programs with FP instructions
MEM_FP_PROGRAMS := bus_err_io

# Lines that the L2 model holds back or answers slowly lie in their own section
MEM_HELD := 80400000
MEM_LDFLAGS := -Wl,--section-start=.held=0x$(MEM_HELD)
MEM_ELFS = $(foreach v,$(MEM_VARIANTS),$(MEM_BUILD)/$(word 1,$(subst :, ,$(v))).elf) \
  $(foreach name,$(MEM_PROGRAMS) $(MEM_FP_PROGRAMS),$(MEM_BUILD)/$(name).elf)

$(foreach v,$(MEM_VARIANTS),$(eval \
$(MEM_BUILD)/$(word 1,$(subst :, ,$(v))).elf: $(CD_DIR)/$(word 2,$(subst :, ,$(v))).S $(MEM_INJ_DEPS) ; \
	@mkdir -p $$(@D) && $$(RISCV_PREFIX)gcc $$(CD_CFLAGS) $$(MEM_LDFLAGS) -D$(word 3,$(subst :, ,$(v))) -o $$@ \
	  $$(CD_START) $$<))

$(MEM_BUILD)/%.elf: $(CD_DIR)/%.S $(MEM_INJ_DEPS)
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CD_CFLAGS) $(MEM_LDFLAGS) $(if $(filter $*,$(MEM_FP_PROGRAMS)),-march=rv64imafdc_zicsr_zifencei) \
	  -o $@ $(CD_START) $<

mem_symbol = $(shell $(RISCV_PREFIX)nm $(MEM_BUILD)/$(1).elf 2>/dev/null | awk '$$3 == "$(2)" {print $$1}')

# The I/O window of bus_err_io, and the slow line that blocks the head in the runahead programs.
# ra_io runs with the filters off (RA_CTRL of 1), because its first blocking miss is issued early
# and has been outstanding longer than RA_SHORT.LIMIT at the entry decision.
MEM_IO_ERR := lo=02020000,+axi_%_hi=02021000
mem_rd_window = +axi_$(1)_$(subst %,$(1),$(2))
MEM_HELD_READ_ERR := lo=$(MEM_HELD),+axi_%_hi=80401000
# bi_four offers up to six back-invalidates at once, so that the core must hold a fifth off, and
# writes MSHR_OCC while misses are open
MEM_BI_FOUR := +bi_rate=150,+bi_max_open=6,+bi_window=64,+apbw0=080:0,+apbw_delay=3000
MEM_RA_SLOW := +axi_lat_lo=$(MEM_HELD),+axi_lat_hi=80400080,+axi_lat=2000,+memlat=300,+axi_l2_lat=14

# Runs as NAME,PROGRAM,SEED[,+PLUSARG...], with the traffic of the directed tests
MEM_TRAFFIC := +axi_jitter=20,+axi_bp=20
MEM_ERR := +inj_mailbox=$(MEM_MAILBOX),+err_clear
MEM_BOX := +inj_mailbox=$(MEM_MAILBOX),+bi_rate=0
MEM_IO_WINDOW := lo=02010000,+axi_wr_%_hi=02011000
MEM_WB_WINDOW := lo=$(MEM_HELD),+axi_wr_%_hi=80401000
mem_wr_window = +axi_wr_$(1)_$(subst %,$(1),$(2))
MEM_SLOW_LINE := +axi_lat_lo=$(MEM_HELD),+axi_lat_hi=80400040,+axi_lat=400
# The second line of the held section, whose write-back waits 300 cycles for its B
MEM_HELD_B := +axi_b_hold_lo=80400040,+axi_b_hold_hi=80400080,+axi_b_hold=300
MEM_CASES = \
  inj_l1d_tag_single,$(MEM_BUILD)/inj_l1d_tag_single.elf,1,$(MEM_TRAFFIC),$(MEM_ERR) \
  inj_l1d_tag_double_dirty,$(MEM_BUILD)/inj_l1d_tag_double_dirty.elf,1,$(MEM_TRAFFIC),$(MEM_ERR),+err_irq_expect=1 \
  inj_l1d_tag_double_clean,$(MEM_BUILD)/inj_l1d_tag_double_clean.elf,1,$(MEM_TRAFFIC),$(MEM_ERR) \
  inj_poison,$(MEM_BUILD)/inj_poison.elf,1,$(MEM_TRAFFIC),$(MEM_ERR),+poison_ok,+err_irq_expect=1,+expect_flipped=1 \
  wb_after_wb,$(MEM_BUILD)/wb_after_wb.elf,1,$(MEM_TRAFFIC),+axi_b_hold_lo=$(MEM_HELD),+axi_b_hold_hi=80400040,+axi_b_hold=500,+expect_wb_after_wb=1 \
  bi_order,$(MEM_BUILD)/bi_order.elf,1,$(MEM_TRAFFIC),$(MEM_BOX),+axi_b_hold_lo=$(MEM_HELD),+axi_b_hold_hi=80400040,+axi_b_hold=300,+axi_lat_lo=80401000,+axi_lat_hi=80401040,+axi_lat=600 \
  bi_fill_replay,$(MEM_BUILD)/bi_fill_replay.elf,1,$(MEM_BOX),$(MEM_SLOW_LINE),+axi_io_lat=80,+ra_ctrl=0 \
  bi_fill_replay_lr,$(MEM_BUILD)/bi_fill_replay_lr.elf,1,$(MEM_BOX),$(MEM_SLOW_LINE),+axi_io_lat=80,+ra_ctrl=0,$(MEM_HELD_B) \
  l2_exclusive,$(MEM_BUILD)/l2_exclusive.elf,1,$(MEM_TRAFFIC),$(MEM_BOX) \
  bus_err_write.slverr,$(MEM_BUILD)/bus_err_write.elf,1,$(MEM_ERR),$(call mem_wr_window,slverr,$(MEM_IO_WINDOW)),$(call mem_wr_window,decerr,$(MEM_WB_WINDOW)),+err_irq_expect=2 \
  bus_err_write.decerr,$(MEM_BUILD)/bus_err_write.elf,2,$(MEM_ERR),$(call mem_wr_window,decerr,$(MEM_IO_WINDOW)),$(call mem_wr_window,slverr,$(MEM_WB_WINDOW)),+err_irq_expect=2 \
  bus_err_walk.slverr,$(MEM_BUILD)/bus_err_walk.elf,1,$(MEM_TRAFFIC),$(MEM_ERR),+axi_slverr_lo=$(MEM_HELD),+axi_slverr_hi=80401000 \
  sfence_pte,$(MEM_BUILD)/sfence_pte.elf,1,+axi_lat_lo=$(MEM_HELD),+axi_lat_hi=80400040,+axi_lat=2500,+across_pc=$(call mem_symbol,sfence_pte,sfence_point),+expect_across=1,+expect_two_walks,+expect_fetch_data_walks \
  mmu_pages,$(MEM_BUILD)/mmu_pages.elf,1,$(MEM_TRAFFIC),+expect_l2tlb_hits,+expect_two_walks \
  bus_err_walk.decerr,$(MEM_BUILD)/bus_err_walk.elf,2,$(MEM_TRAFFIC),$(MEM_ERR),+axi_decerr_lo=$(MEM_HELD),+axi_decerr_hi=80401000 \
  bus_err_io.slverr,$(MEM_BUILD)/bus_err_io.elf,1,$(MEM_TRAFFIC),$(MEM_ERR),$(call mem_rd_window,slverr,$(MEM_IO_ERR)),$(call \
    mem_rd_window,decerr,$(MEM_HELD_READ_ERR)),+err_irq_expect=1 \
  bus_err_io.decerr,$(MEM_BUILD)/bus_err_io.elf,2,$(MEM_TRAFFIC),$(MEM_ERR),$(call mem_rd_window,decerr,$(MEM_IO_ERR)),$(call \
    mem_rd_window,slverr,$(MEM_HELD_READ_ERR)),+err_irq_expect=1 \
  inj_l1d_data_clean,$(MEM_BUILD)/inj_l1d_data_clean.elf,1,$(MEM_TRAFFIC),$(MEM_ERR) \
  inj_ra_poison,$(MEM_BUILD)/inj_ra_poison.elf,1,$(MEM_ERR),+poison_ok,$(MEM_RA_SLOW),+bi_rate=0,+ra_poison_pc=$(call \
    mem_symbol,inj_ra_poison,ra_poison_load),+expect_ra_poison=1 \
  ra_io,$(MEM_BUILD)/ra_io.elf,1,$(MEM_RA_SLOW),+bi_rate=0,+ra_ctrl=1,+ra_io_pc=$(call mem_symbol,ra_io,ra_io_load),+expect_ra_io=1 \
  bi_four,$(CD_BUILD)/bi_traffic.elf,7,$(MEM_TRAFFIC),$(MEM_BI_FOUR)

# The DTLB thrash on smt2, one copy of the program per hart
MEM_THRASH_ELFS := $(MEM_BUILD)/hart0/mmu_thrash.elf $(MEM_BUILD)/hart1/mmu_thrash.elf
$(MEM_BUILD)/hart%/mmu_thrash.elf: $(CD_DIR)/mmu_thrash.S $(MEM_INJ_DEPS) $(CD_DIR)/priv_test.h
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CD_CFLAGS) -UJC_HART -DJC_HART=$* -Wl,--defsym=jc_boot_address=$(if $(filter 1,$*),$(SMT2_HART1_BOOT),0x80000000) \
	  -o $@ $(CD_START) $<
MEM_SMT2_CASES = mmu_thrash,$(MEM_BUILD)/hart0/mmu_thrash.elf,1,+elf1=$(MEM_BUILD)/hart1/mmu_thrash.elf,$(MEM_TRAFFIC),+expect_two_hart_walks

# Runs that fail on faults of the core, each with its reason in a comment
MEM_KNOWN ?=

# Programs that Spike can run are checked against it through the reference model first, and
# bus_err_walk with its error window unmapped, as in test-core-directed-refmodel
MEM_SPIKE_PROGRAMS := wb_after_wb sfence_pte mmu_pages
MEM_WALK_UNMAPPED := -m0x80000000:0x400000,0x80401000:0x1000000

.PHONY: test-mem-refmodel
test-mem-refmodel: $(MEM_ELFS) $(MEM_THRASH_ELFS) $(CD_ISS)
	$(PYTHON) dv/scripts/refmodel_test.py --iss $(CD_ISS) --spike $(SPIKE) --work $(MEM_BUILD)/logs \
	  $(foreach name,$(MEM_SPIKE_PROGRAMS),$(MEM_BUILD)/$(name).elf) $(MEM_BUILD)/hart0/mmu_thrash.elf \
	  $(MEM_BUILD)/hart1/mmu_thrash.elf:1
	@tohost=$$($(RISCV_PREFIX)nm $(MEM_BUILD)/bus_err_walk.elf | awk '$$3 == "tohost" {print $$1}'); \
	timeout 60 $(SPIKE) --isa=rv64imac_zicntr $(MEM_WALK_UNMAPPED) -l --log-commits \
	  --log=$(MEM_BUILD)/logs/bus_err_walk.spike.log $(MEM_BUILD)/bus_err_walk.elf; \
	faults=$$(grep -c 'exception trap_.*_access_fault' $(MEM_BUILD)/logs/bus_err_walk.spike.log); \
	if grep -q "mem 0x$$tohost 0x0000000000000001$$" $(MEM_BUILD)/logs/bus_err_walk.spike.log && [ $$faults -eq 4 ]; then \
	  echo "test-mem-refmodel: bus_err_walk with its window unmapped: ok, 4 access faults"; \
	else \
	  echo "test-mem-refmodel: bus_err_walk with its window unmapped: FAIL, $$faults access faults"; exit 1; \
	fi

TESTS += test-mem-refmodel test-mem
COVERAGE_RUNS += mem-runs
COVERAGE_DATA += $(MEM_RUN_DIR)

.PHONY: test-mem mem-runs mem-programs
mem-programs: $(MEM_ELFS)

mem-runs: core-model $(MEM_ELFS) $(CD_BUILD)/bi_traffic.elf
	@rm -rf $(MEM_RUN_DIR)
	@mkdir -p $(MEM_RUN_DIR)
	@$(PYTHON) dv/scripts/core_test.py --name test-mem --bin $(CORE_BIN) --work $(MEM_RUN_DIR) \
	  --jobs $(CORE_JOBS) --timeout $(CORE_TIMEOUT) --plusarg=+max_cycles=3000000 \
	  $(addprefix --known=,$(MEM_KNOWN)) $(MEM_CASES); echo $$? > $(MEM_BUILD)/status

test-mem: mem-runs
	@test "$$(cat $(MEM_BUILD)/status)" = 0

# The DTLB thrash from both harts on the smt2 model, whose coverage joins make coverage
MEM_SMT2_KNOWN ?=
TESTS += test-mem-smt2
COVERAGE_RUNS += mem-smt2-runs
COVERAGE_DATA += $(MEM_BUILD)/smt2

.PHONY: test-mem-smt2 mem-smt2-runs
mem-smt2-runs: core-model-smt2 $(MEM_THRASH_ELFS)
	@rm -rf $(MEM_BUILD)/smt2
	@mkdir -p $(MEM_BUILD)/smt2
	@$(PYTHON) dv/scripts/core_test.py --name test-mem-smt2 --bin $(SMT2_BIN) --work $(MEM_BUILD)/smt2 \
	  --jobs 1 --timeout $(CORE_TIMEOUT) --plusarg=+max_cycles=3000000 \
	  $(addprefix --known=,$(MEM_SMT2_KNOWN)) $(MEM_SMT2_CASES); echo $$? > $(MEM_BUILD)/status.smt2

test-mem-smt2: mem-smt2-runs
	@test "$$(cat $(MEM_BUILD)/status.smt2)" = 0
