# Runahead invariants and corner cases at the top level

# The invariant checker is bound inside jc_core in every top-level model
TB_EXTRA += dv/sva/jc_ra_inv_checker.sv dv/sva/jc_ra_inv_bind.sv

RA_DIR := dv/tests/cases
RA_BUILD = $(BUILD)/ra
RA_JOBS ?= 3
RA_TIMEOUT ?= 1800
RA_HART1_BOOT := 0x81000000
RA_DEPS = $(CASES_DEPS) $(RA_DIR)/ra_chase.h

.SECONDEXPANSION:

# Programs of the runahead tests, linked for hart 0 and for hart 1. A variant names its source
# in RA_SRC_name and its defines in RA_CFLAGS_name.
RA_SRC_ra_chase_short := ra_chase
RA_CFLAGS_ra_chase_short := -DRA_STEPS=120
RA_SRC_ra_chase_irq := ra_chase
RA_CFLAGS_ra_chase_irq := -DRA_IRQ
RA_SRC_ra_chase_irq_long := ra_chase
RA_CFLAGS_ra_chase_irq_long := -DRA_IRQ -DRA_STEPS=4000
RA_SRC_ra_bi_resv_short := ra_bi_resv
RA_CFLAGS_ra_bi_resv_short := -DRA_STEPS=80
RA_SRC_ra_inv_branch_short := ra_inv_branch
RA_CFLAGS_ra_inv_branch_short := -DRA_STEPS=60
RA_SRC_ra_mlp_short := ra_mlp
RA_CFLAGS_ra_mlp_short := -DRA_STEPS=150
RA_SRC_ra_overlap_irq := ra_overlap
RA_CFLAGS_ra_overlap_irq := -DRA_IRQ -DRA_STEPS=120
ra_src = $(RA_DIR)/$(or $(RA_SRC_$(1)),$(1)).S

$(RA_BUILD)/h0/%.elf: $$(call ra_src,$$*) $$(RA_DEPS)
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) $(RA_CFLAGS_$*) -DJC_HART=0 \
	  -Wl,--defsym=jc_boot_address=0x80000000 -o $@ $(CASES_START) $<

$(RA_BUILD)/h1/%.elf: $$(call ra_src,$$*) $$(RA_DEPS)
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) $(RA_CFLAGS_$*) -DJC_HART=1 \
	  -Wl,--defsym=jc_boot_address=$(RA_HART1_BOOT) -o $@ $(CASES_START) $<

# Random programs built to miss, for each hart: rand<seed> with 60 steps of the chase, rshort<seed>
# with 20
RA_EPISODES_rand := 60
RA_EPISODES_rshort := 20
define ra_rand_rules
$(RA_BUILD)/src/h$(2)-$(1)%.S: dv/scripts/ra_randprog.py dv/scripts/randprog.py
	@mkdir -p $$(@D)
	@$(PYTHON) $$< --seed $$* --hart $(2) --episodes $(RA_EPISODES_$(1)) --output $$@
$(RA_BUILD)/h$(2)/$(1)%.elf: $(RA_BUILD)/src/h$(2)-$(1)%.S $$$$(RA_DEPS)
	@mkdir -p $$(@D)
	$$(RISCV_PREFIX)gcc $$(CASES_ARCH) $$(CASES_CFLAGS) -DJC_HART=$(2) \
	  -Wl,--defsym=jc_boot_address=$(if $(filter 1,$(2)),$(RA_HART1_BOOT),0x80000000) -o $$@ $$(CASES_START) $$<
endef
$(foreach kind,rand rshort,$(foreach hart,0 1,$(eval $(call ra_rand_rules,$(kind),$(hart)))))

.SECONDARY:

ra_h0 = $(RA_BUILD)/h0/$(1).elf
ra_h1 = $(RA_BUILD)/h1/$(1).elf
ra_kernel = $(CASES_BUILD)/hart0/$(1).elf

# Settings of the runs: no backpressure, so that runahead alone changes the timing
RA_PLUSARGS := +memlat=300 +axi_l2_lat=14 +max_cycles=4000000 +stall_cycles=40000
RA_SMT_CAP16 := +apbw0=010:1002
RA_SMT_CAP0 := +apbw0=010:0002
ra_entry = +apbw1=104:$(1)
# Hart 0 at RA_ENTRY.THRESHOLD 8 and RA_SHORT.LIMIT 1,000 for the overlap program. At the reset
# limit of 200 and a 300-cycle miss, a head load on a line that the last period prefetched early
# has waited on that line for at least half the blocking miss plus the threshold and the
# refetch, more than 200 cycles, so the short filter counts it before the overlap filter is
# evaluated (39 of 39 decisions in ra_overlap_early). The threshold of 8 leaves room for the
# probe to be prefetched within the first half of the blocking miss.
RA_OVERLAP_SET := +apbw1=104:8,+apbw2=108:3e8
# External interrupt pulses timed from each read of the chase region, stepping over the cycles
# in which the blocking fill can arrive
RA_IRQ_RD_MIN := 290
RA_IRQ_RD_MAX := 320
RA_IRQ_AT_FILL := +irq_rd_lo=addr:ra_chase,+irq_rd_hi=addr:ra_chase_end,+irq_rd_min=$(RA_IRQ_RD_MIN),+irq_rd_max=$(RA_IRQ_RD_MAX)

# Runahead on and off, commit logs compared hart by hart: random programs that miss, on st1.
# make test runs two seeds and make ra-full the next eight.
RA_ONOFF_SEEDS ?= 1 2
RA_ONOFF_MORE_SEEDS ?= 3 4 5 6 7 8 9 10
ra_onoff = $(foreach s,$(1),onoff-rshort$(s),$(call ra_h0,rshort$(s)),$(s),@onoff)
RA_ONOFF_CASES = $(call ra_onoff,$(RA_ONOFF_SEEDS))
RA_ONOFF_KERNELS ?= intkernel hashprobe listwalk compute

# Corner cases on st1, each with the cover point of its case. Those marked short in make test
# run a shorter program than their long form in make ra-full.
RA_ST1_CASES = \
  ra_fill_at_entry,$(call ra_h0,ra_chase),1,+memlat=100,+axi_jitter=200,+ra_ctrl=1,$(call ra_entry,c8),@cover=cp_ra_fill_at_decision,@cover=cp_ra_fill_at_entry \
  ra_irq,$(call ra_h0,ra_chase_irq),2,+mtimecmp0=2000,+mtip_width=400,+mtip_period=1009,@cover=cp_ra_exit_irq,@cover=cp_ra_irq_at_load \
  ra_inv_branch_exit,$(call ra_h0,ra_inv_branch_short),3,+ra_ctrl=1,@cover=cp_ra_exit_branch_open,@cover=cp_ra_exit_div_busy \
  ra_pf_bus_err,$(call ra_h0,ra_pf_bus_err),4,+axi_slverr_lo=80400000,+axi_slverr_hi=80401000,@cover=cp_ra_pf_bus_err,@pfdrop=0 \
  ra_st_ld,$(call ra_h0,ra_st_ld),5,+ra_ctrl=1,+ra_probe_lo=sym:ra_probe,+ra_probe_hi=sym:ra_probe_end,+ra_bad_lo=sym:ra_bad,+ra_bad_hi=sym:ra_bad_end,@cover=cp_ra_probe_prefetch \
  ra_bi_reserved,$(call ra_h0,ra_bi_resv_short),6,+ra_ctrl=1,+bi_rate=10,+bi_window=2,+bi_cold=0,@cover=cp_ra_bi_reserved \
  ra_useless_recover,$(call ra_h0,ra_chase_short),7,+ra_ctrl=9,@useless=0,@cover=cp_ra_flt_useless \
  ra_no_free_mshr,$(call ra_h0,ra_chase_short),8,+ra_ctrl=9,$(RA_SMT_CAP0),@nouseless=0,@cover=cp_ra_no_free_mshr \
  ra_disable_mid,$(call ra_h0,ra_chase_short),9,+ra_disable_mid=10,@cover=cp_ra_exit_disable \
  ra_overlap,$(call ra_kernel,hashprobe),10,@overlap=0,@cover=cp_ra_flt_overlap \
  ra_overlap_early,$(call ra_h0,ra_overlap),17,$(RA_OVERLAP_SET),@overlap=0,@cover=cp_ra_flt_overlap,@cover=cp_ra_ovl_kept \
  ra_irq_fill_sweep,$(call ra_h0,ra_overlap_irq),18,$(RA_OVERLAP_SET),$(RA_IRQ_AT_FILL),@cover=cp_ra_irq_with_fill,@cover=cp_ra_exit_irq \
  ra_l1_alone,$(call ra_h0,ra_l1_loop),19,@ipc=0 \
  ra_walk_exit,$(call ra_h0,ra_walk),14,+ra_ctrl=1,+axi_lat_lo=addr:ra_pt,+axi_lat_hi=addr:ra_pt_end,+axi_lat=900,@cover=cp_walk_across_exit

# Corner cases and one runahead on and off pair on smt2, ra_detach short in make test
RA_COVER_BOTH_FULL := @enter=0,@enter=1,@cover=cp_mshr_full_both_ra,@cover=cp_ra_no_free_mshr
# ra_both_full again with RA_ENTRY.THRESHOLD 0 on both harts, so that a period can start in the
# first cycle in which its load waits, before an MSHR frees
RA_THRESHOLD0 := +apbw1=104:0,+apbw2=204:0
RA_COVER_DETACH := @enter=0,@cover=cp_ra_detach,@cover=cp_ren_ra_period
# Hart 0 runs ahead with PF_CAP at 16 beside hart 1's L1-resident loop, whose IPC is printed
# beside that of ra_l1_alone in make test-ra
RA_COVER_PRIO := @enter=0,@ipc=1,@cover=cp_ra_drop_no_mshr
RA_SMT2_CASES = \
  ra_both_full,$(call ra_h0,ra_mlp),11,+elf1=$(call ra_h1,ra_mlp),$(RA_SMT_CAP16),$(RA_COVER_BOTH_FULL) \
  ra_both_full_thr0,$(call ra_h0,ra_mlp),11,+elf1=$(call ra_h1,ra_mlp),$(RA_SMT_CAP16),$(RA_THRESHOLD0),$(RA_COVER_BOTH_FULL) \
  ra_detach,$(call ra_h0,ra_mlp_short),12,+elf1=$(call ra_h1,rshort11),$(RA_COVER_DETACH) \
  ra_prio_l1,$(call ra_h0,ra_mlp_short),20,+elf1=$(call ra_h1,ra_l1_loop),$(RA_SMT_CAP16),$(RA_COVER_PRIO) \
  ra_atomics,$(call ra_h0,ra_amo_h0),13,+elf1=$(call ra_h1,ra_amo_h1),@enter=0,@cover=cp_ra_amo_other_resv,@cover=cp_ra_watch_locked \
  onoff-smt2-rshort12,$(call ra_h0,rshort12),12,+elf1=$(call ra_h1,rshort13),@onoff

# make ra-full runs what make test leaves out: more random programs, every kernel including the
# FP one, the long forms of the short corner cases, the plan's both-harts list-walk, and an
# interrupt that meets the blocking fill in one cycle
RA_FULL_SEEDS ?= $(shell seq 1 30)
RA_FULL_ST1 = $(call ra_onoff,$(RA_ONOFF_MORE_SEEDS)) \
  $(foreach s,$(RA_FULL_SEEDS),onoff-rand$(s),$(call ra_h0,rand$(s)),$(s),@onoff) \
  $(foreach k,$(RA_ONOFF_KERNELS) sgemm,onoff-$(k),$(call ra_kernel,$(k)),1,@onoff) \
  ra_inv_branch_exit_long,$(call ra_h0,ra_inv_branch),3,+ra_ctrl=1,@cover=cp_ra_exit_branch_open,@cover=cp_ra_exit_div_busy \
  ra_bi_reserved_long,$(call ra_h0,ra_bi_resv),6,+ra_ctrl=1,+bi_rate=10,+bi_window=2,+bi_cold=0,@cover=cp_ra_bi_reserved \
  ra_irq_fill,$(call ra_h0,ra_chase_irq_long),15,+irq_rate=700,+irq_width=300,+irq_mask=4,@cover=cp_ra_irq_with_fill
RA_FULL_SMT2 = \
  ra_detach_long,$(call ra_h0,ra_mlp),12,+elf1=$(call ra_h1,rand11),$(RA_COVER_DETACH) \
  onoff-smt2-rshort14,$(call ra_h0,rshort14),14,+elf1=$(call ra_h1,rshort15),@onoff \
  ra_both_full_listwalk,$(call ra_kernel,listwalk),16,+elf1=$(CASES_BUILD)/hart1/listwalk.elf,$(RA_SMT_CAP16),@enter=0,@enter=1,@cover=cp_mshr_full_both_ra \
  $(foreach s,16 18 20 22 24,onoff-smt2-rand$(s),$(call ra_h0,rand$(s)),$(s),+elf1=$(call ra_h1,rand$(shell echo $$(($(s) + 1)))),@onoff)

# Cases that fail on known faults, each listed in the known issues with its reason. ra_overlap:
# under the per-MSHR overlap marks no head load of hash-probe waits on a line that the last
# period prefetched early, so no decision is blocked and cp_ra_flt_overlap stays at zero
# (ra_overlap_early is blocked as the jc_ra document says). ra_both_full: with the merged design
# no period ends without a free MSHR, at 150 or 300 steps a hart, so cp_ra_no_free_mshr stays at
# zero (ra_both_full_thr0 reaches it). onoff-intkernel and onoff-compute (make ra-full): the
# L1-resident kernels never have a head load that waits 32 cycles on an L1D miss, so no entry
# decision is taken and the check that runahead was entered fails. Their commit logs match.
# ra_irq_fill (make ra-full): in 4,000 chase steps with random MEIP pulses no interrupt is
# pending in the cycle of a blocking fill, so cp_ra_irq_with_fill stays at zero. The run
# itself passes.
RA_KNOWN ?= ra_overlap ra_both_full onoff-intkernel onoff-compute ra_irq_fill

ra_elfs = $(sort $(foreach c,$(1),$(word 2,$(subst $(comma), ,$(c))) $(patsubst +elf1=%,%,$(filter +elf1=%,$(subst $(comma), ,$(c))))))

RA_ST1_RUN = $(RA_ONOFF_CASES) $(RA_ST1_CASES)
RA_SMT2_RUN = $(RA_SMT2_CASES)

.PHONY: test-ra test-ra-smt2 ra-runs ra-smt2-runs ra-full ra-full-st1 ra-full-smt2

ra-runs: core-model $$(call ra_elfs,$$(RA_ST1_RUN))
	@rm -rf $(RA_BUILD)/st1
	@$(PYTHON) dv/scripts/ra_test.py --name test-ra --bin $(CORE_BIN) --work $(RA_BUILD)/st1 --jobs $(RA_JOBS) \
	  --timeout $(RA_TIMEOUT) --nm $(RISCV_PREFIX)nm $(addprefix --plusarg=,$(RA_PLUSARGS)) \
	  $(addprefix --known=,$(RA_KNOWN)) $(RA_ST1_RUN); echo $$? > $(RA_BUILD)/st1.status

test-ra: ra-runs
	@test "$$(cat $(RA_BUILD)/st1.status)" = 0

ra-smt2-runs: core-model-smt2 $$(call ra_elfs,$$(RA_SMT2_RUN))
	@rm -rf $(RA_BUILD)/smt2
	@$(PYTHON) dv/scripts/ra_test.py --name test-ra-smt2 --bin $(SMT2_BIN) --work $(RA_BUILD)/smt2 --jobs $(RA_JOBS) \
	  --timeout $(RA_TIMEOUT) --nm $(RISCV_PREFIX)nm $(addprefix --plusarg=,$(RA_PLUSARGS)) \
	  $(addprefix --known=,$(RA_KNOWN)) $(RA_SMT2_RUN); echo $$? > $(RA_BUILD)/smt2.status

test-ra-smt2: ra-smt2-runs
	@test "$$(cat $(RA_BUILD)/smt2.status)" = 0

ra-full-st1: core-model $$(call ra_elfs,$$(RA_FULL_ST1))
	@rm -rf $(RA_BUILD)/full-st1
	@$(PYTHON) dv/scripts/ra_test.py --name ra-full-st1 --bin $(CORE_BIN) --work $(RA_BUILD)/full-st1 --jobs $(RA_JOBS) \
	  --timeout $(RA_TIMEOUT) --nm $(RISCV_PREFIX)nm $(addprefix --plusarg=,$(RA_PLUSARGS)) \
	  $(addprefix --known=,$(RA_KNOWN)) $(RA_FULL_ST1)

ra-full-smt2: core-model-smt2 $$(call ra_elfs,$$(RA_FULL_SMT2))
	@rm -rf $(RA_BUILD)/full-smt2
	@$(PYTHON) dv/scripts/ra_test.py --name ra-full-smt2 --bin $(SMT2_BIN) --work $(RA_BUILD)/full-smt2 --jobs $(RA_JOBS) \
	  --timeout $(RA_TIMEOUT) --nm $(RISCV_PREFIX)nm $(addprefix --plusarg=,$(RA_PLUSARGS)) \
	  $(addprefix --known=,$(RA_KNOWN)) $(RA_FULL_SMT2)

# Both lists one after the other, so that a failure of the first does not hide the second
ra-full:
	@status=0; $(MAKE) --no-print-directory ra-full-st1 || status=1; \
	  $(MAKE) --no-print-directory ra-full-smt2 || status=1; exit $$status

TESTS += test-ra test-ra-smt2
COVERAGE_RUNS += ra-runs ra-smt2-runs
COVERAGE_DATA += $(RA_BUILD)/st1 $(RA_BUILD)/smt2
FULL_TARGETS += ra-full
