# Two-hart tests on smt2: the RVWMO checker, litmus programs, contention and hart isolation

# Checkers of caps, WFI and isolation events, bound inside jc_core in every top-level build
TB_EXTRA += dv/sva/jc_smt_checker.sv dv/sva/jc_smt_bind.sv

SMT_BUILD = $(BUILD)/smt
SMT_BIN = $(TB_BUILD)/smt2/obj/Vtb
SMT_JOBS ?= 3
SMT_TIMEOUT ?= 1800

# Self-test of the RVWMO checker on hand-made traces, forbidden ones included
TESTS += test-rvwmo
RVWMO_TEST_BIN = $(REFMODEL_BUILD)/jc_ref_rvwmo_test

$(RVWMO_TEST_BIN): dv/refmodel/tests/jc_ref_rvwmo_test.cc dv/refmodel/jc_ref_rvwmo.cc dv/refmodel/jc_ref_rvwmo.h
	@mkdir -p $(@D)
	$(REFMODEL_CXX) $(REFMODEL_CXXFLAGS) -o $@ $(filter %.cc,$^)

.PHONY: test-rvwmo
test-rvwmo: $(RVWMO_TEST_BIN)
	$(RVWMO_TEST_BIN)

# Programs of both harts, linked at each hart's boot address
SMT_CASES_DEPS = $(CASES_DEPS) $(CASES_DIR)/litmus.h
smt_link = $(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) -DJC_HART=$(1) \
  -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart$(1))

# Litmus programs: each pattern without ordering (o0), with fences (o1) and with acquire and
# release atomics (o2); CoRR needs no ordering. LITMUS_ITERS sets the iterations of a run.
LITMUS_PATTERNS := mp sb lb s r 2p2w
LITMUS_NAMES := $(foreach p,$(LITMUS_PATTERNS),$(foreach o,0 1 2,litmus_$(p)_o$(o))) litmus_corr_o0
LITMUS_ITERS ?= 40
litmus_source = $(CASES_DIR)/$(word 1,$(subst _o, ,$(1))).S
litmus_order = $(word 2,$(subst _o, ,$(1)))
litmus_elf = $(SMT_BUILD)/iters$(2)/hart$(3)/$(1).elf

define litmus_rule
$(call litmus_elf,$(1),$(2),$(3)): $(call litmus_source,$(1)) $$(SMT_CASES_DEPS)
	@mkdir -p $$(@D)
	$$(call smt_link,$(3)) -DLITMUS_ORDER=$(call litmus_order,$(1)) -DLITMUS_ITERS=$(2) -o $$@ $(CASES_START) $$<
endef

LITMUS_FULL_ITERS := 600
$(foreach n,$(LITMUS_NAMES),$(foreach i,$(sort $(LITMUS_ITERS) $(LITMUS_FULL_ITERS)),$(foreach h,0 1,$(eval \
  $(call litmus_rule,$(n),$(i),$(h))))))

# One run per program; the seed changes the latencies, backpressure and back-invalidates
SMT_PLUSARGS = $(CORE_PLUSARGS)
litmus_case = $(1)$(4),$(call litmus_elf,$(1),$(2),0),$(3),+elf1=$(call litmus_elf,$(1),$(2),1)
LITMUS_CASES = $(foreach n,$(LITMUS_NAMES),$(call litmus_case,$(n),$(LITMUS_ITERS),1))
LITMUS_ELFS = $(foreach n,$(LITMUS_NAMES),$(foreach h,0 1,$(call litmus_elf,$(n),$(LITMUS_ITERS),$(h))))
LITMUS_FULL_CASES = $(foreach s,2 3 4,$(foreach n,$(LITMUS_NAMES),$(call litmus_case,$(n),$(LITMUS_FULL_ITERS),$(s),_s$(s)))) \
  $(foreach n,$(LITMUS_NAMES),$(call litmus_case,$(n),$(LITMUS_FULL_ITERS),5,_fast),+memlat=20,+axi_bp=0,+axi_jitter=0)
LITMUS_FULL_ELFS = $(foreach n,$(LITMUS_NAMES),$(foreach h,0 1,$(call litmus_elf,$(n),$(LITMUS_FULL_ITERS),$(h))))

# Contention on shared counters and reservations
$(SMT_BUILD)/hart%/smt_contention.elf: $(CASES_DIR)/smt_contention.S $$(SMT_CASES_DEPS)
	@mkdir -p $(@D)
	$(call smt_link,$*) -o $@ $(CASES_START) $<

CONTENTION_CASES = contention,$(SMT_BUILD)/hart0/smt_contention.elf,1,+elf1=$(SMT_BUILD)/hart1/smt_contention.elf \
  contention_fast,$(SMT_BUILD)/hart0/smt_contention.elf,2,+elf1=$(SMT_BUILD)/hart1/smt_contention.elf,+memlat=20,+axi_bp=0
CONTENTION_ELFS = $(SMT_BUILD)/hart0/smt_contention.elf $(SMT_BUILD)/hart1/smt_contention.elf

# Random programs that share a region, for the pairs of test-core-smt2
SMT_SHARED_BUILD = $(SMT_BUILD)/srand
$(SMT_SHARED_BUILD)/shared_seed%.S: dv/scripts/randprog.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/randprog.py --seed $* --shared --output $@

$(SMT_SHARED_BUILD)/hart0/seed%.elf: $(SMT_SHARED_BUILD)/shared_seed%.S $$(CASES_DEPS)
	@mkdir -p $(@D)
	$(call smt_link,0) -o $@ $(CASES_START) $<

$(SMT_SHARED_BUILD)/hart1/seed%.elf: $(SMT_SHARED_BUILD)/shared_seed%.S $$(CASES_DEPS)
	@mkdir -p $(@D)
	$(call smt_link,1) -o $@ $(CASES_START) $<

.PRECIOUS: $(SMT_SHARED_BUILD)/shared_seed%.S

# Runs that fail today on known core faults, each named in the known issues. None fails now.
# iso-wfi-wake runs the WFI case of iso-wfi-runahead on another seed without the assertion
# that a hart in WFI holds nothing, so that its wakes are checked on their own.
SMT_KNOWN ?=

TESTS += test-smt-litmus test-smt-contention test-smt-isolation
.PHONY: test-smt-litmus test-smt-contention test-smt-full smt-model

smt-model: core-model-smt2

smt_run = $(PYTHON) dv/scripts/core_test.py --name $(1) --bin $(SMT_BIN) --work $(SMT_BUILD)/logs/$(1) \
  --jobs $(SMT_JOBS) --timeout $(SMT_TIMEOUT) $(addprefix --plusarg=,$(SMT_PLUSARGS)) \
  $(addprefix --known=,$(SMT_KNOWN)) $(2)

test-smt-litmus: smt-model $$(LITMUS_ELFS)
	@$(call smt_run,$@,$(LITMUS_CASES))

test-smt-contention: smt-model $$(CONTENTION_ELFS)
	@$(call smt_run,$@,$(CONTENTION_CASES))

# Every litmus program for 15 times the iterations on three seeds and at a short latency
test-smt-full: smt-model $$(LITMUS_FULL_ELFS) $$(CONTENTION_ELFS)
	@$(call smt_run,$@,$(LITMUS_FULL_CASES) $(CONTENTION_CASES))

# Hart isolation: trap floods, caps at their extremes, interrupts to both harts in one
# cycle, WFI beside runahead, and both harts under Sv39 with their own ASIDs
ISOLATE_KINDS := flood:1 irq:2 wfi:3 sv39:4 stream:5
isolate_elf = $(SMT_BUILD)/hart$(2)/smt_isolate_$(1).elf
$(foreach k,$(ISOLATE_KINDS),$(foreach h,0 1,$(eval \
$(call isolate_elf,$(word 1,$(subst :, ,$(k))),$(h)): $(CASES_DIR)/smt_isolate.S $$$$(CASES_DEPS) ; \
	@mkdir -p $$(@D) && $$(call smt_link,$(h)) -DISOLATE_KIND=$(word 2,$(subst :, ,$(k))) -o $$@ $(CASES_START) $$<)))

# Caps through APB after reset: hart 0 at one of everything (CAP_A, CAP_B, CAP_C at 0x110 to
# 0x118) and hart 1 at its whole structures (zero), the reverse, both at one, and both at
# their structures or above them
CAPS_MIN0 := +apbw0=110:01010101 +apbw1=114:01010101 +apbw2=118:1 +apbw3=210:0 +apbw4=214:0 +apbw5=218:0
CAPS_MIN1 := +apbw0=110:0 +apbw1=114:0 +apbw2=118:0 +apbw3=210:01010101 +apbw4=214:01010101 +apbw5=218:1
CAPS_MINALL := +apbw0=110:01010101 +apbw1=114:01010101 +apbw2=118:1 +apbw3=210:01010101 +apbw4=214:01010101 \
  +apbw5=218:1
CAPS_MAX := +apbw0=110:10182020 +apbw1=114:14181414 +apbw2=118:4 +apbw3=210:1f1f3f3f +apbw4=214:1f1f1f1f +apbw5=218:7
plus_list = $(subst $(space),$(comma),$(strip $(1)))

# Timer pulses rise on both harts in one cycle; hart 0 alone is woken from WFI, while the
# runahead filters are off so that hart 1 runs ahead on most misses
IRQ_BOTH := +mtimecmp0=800 +mtimecmp1=800 +mtip_width=40 +mtip_period=1500
WFI_WAKE := +mtimecmp0=3000 +mtip_width=40 +mtip_period=2500 +ra_ctrl=1

# The other hart's commits stay within this many cycles of each other while a hart floods
ISOLATE_GAP ?= 1000
ISOLATE_CASES = \
  iso-flood-rand,$(call isolate_elf,flood,0),1,+elf1=$(SMT2_RAND_BUILD)/seed8.elf,+commit_gap_max=$(ISOLATE_GAP) \
  iso-rand-flood,$(RANDPROG_BUILD)/seed7.elf,2,+elf1=$(call isolate_elf,flood,1),+commit_gap_max=$(ISOLATE_GAP) \
  iso-caps-min0,$(RANDPROG_BUILD)/seed14.elf,3,+elf1=$(SMT2_RAND_BUILD)/seed15.elf,$(call plus_list,$(CAPS_MIN0)) \
  iso-caps-min1,$(RANDPROG_BUILD)/seed11.elf,4,+elf1=$(SMT2_RAND_BUILD)/seed16.elf,$(call plus_list,$(CAPS_MIN1)) \
  iso-caps-minall,$(RANDPROG_BUILD)/seed17.elf,5,+elf1=$(SMT2_RAND_BUILD)/seed13.elf,$(call plus_list,$(CAPS_MINALL)) \
  iso-caps-max,$(call isolate_elf,flood,0),6,+elf1=$(SMT2_RAND_BUILD)/seed18.elf,$(call plus_list,$(CAPS_MAX)) \
  iso-irq-both,$(call isolate_elf,irq,0),7,+elf1=$(call isolate_elf,irq,1),$(call plus_list,$(IRQ_BOTH)) \
  iso-wfi-runahead,$(call isolate_elf,wfi,0),8,+elf1=$(call isolate_elf,stream,1),+memlat=300,$(call \
  plus_list,$(WFI_WAKE)) \
  iso-wfi-wake,$(call isolate_elf,wfi,0),10,+elf1=$(call isolate_elf,stream,1),+memlat=300,+no_wfi_hold_check,$(call \
  plus_list,$(WFI_WAKE)) \
  iso-sv39,$(call isolate_elf,sv39,0),9,+elf1=$(call isolate_elf,sv39,1)
ISOLATE_ELFS = $(foreach k,flood irq wfi sv39 stream,$(call isolate_elf,$(k),0) $(call isolate_elf,$(k),1)) \
  $(foreach n,7 11 14 17,$(RANDPROG_BUILD)/seed$(n).elf) $(foreach n,8 13 15 16 18,$(SMT2_RAND_BUILD)/seed$(n).elf)

.PHONY: test-smt-isolation
test-smt-isolation: smt-model $$(ISOLATE_ELFS)
	@$(call smt_run,$@,$(ISOLATE_CASES))
FULL_TARGETS += test-smt-full

# The two-hart runs of make test add their coverage data to make coverage
COVERAGE_RUNS += test-smt-litmus test-smt-contention test-smt-isolation
COVERAGE_DATA += $(SMT_BUILD)/logs/test-smt-litmus $(SMT_BUILD)/logs/test-smt-contention \
  $(SMT_BUILD)/logs/test-smt-isolation

# Compute's share of its st1 IPC beside hash-probe on smt2, at MEMLAT=300 and every APB
# register at reset, with the grant and load-pipe monitors. The models are built in a folder
# of their own, so that the monitors never enter the models of the tests.
SMT_SHARE_BUILD = $(BUILD)/smt-share
SMT_SHARE_MONITORS := dv/tb/jc_grant_monitor.sv dv/tb/jc_ldpipe_monitor.sv
SMT_SHARE_ELFS = $(CASES_BUILD)/hart0/compute.elf $(CASES_BUILD)/hart0/hashprobe.elf $(CASES_BUILD)/hart1/compute.elf
smt_share_sim = $(MAKE) --no-print-directory BUILD=$(abspath $(SMT_SHARE_BUILD)) TB_MONITORS="$(SMT_SHARE_MONITORS)" \
  MEMLAT=300 SEED=$(SEED) VARIANT=$(1) $(2) sim > $(SMT_SHARE_BUILD)/$(1).log 2>&1 || \
  { tail -20 $(SMT_SHARE_BUILD)/$(1).log; exit 1; }

.PHONY: smt-share
smt-share: $$(SMT_SHARE_ELFS)
	@mkdir -p $(SMT_SHARE_BUILD)
	@echo "smt-share: compute alone on st1"
	@$(call smt_share_sim,st1,ELF0=$(abspath $(CASES_BUILD)/hart0/compute.elf))
	@echo "smt-share: hash-probe on hart 0 and compute on hart 1 on smt2"
	@$(call smt_share_sim,smt2,ELF0=$(abspath $(CASES_BUILD)/hart0/hashprobe.elf) \
	  ELF1=$(abspath $(CASES_BUILD)/hart1/compute.elf))
	@$(PYTHON) dv/scripts/smt_share.py --st1 $(SMT_SHARE_BUILD)/st1.log --smt2 $(SMT_SHARE_BUILD)/smt2.log
