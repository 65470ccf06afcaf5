# Directed programs of jc_core: build, reference model against Spike, and runs on the core

CD_DIR := dv/tests/cases
CD_BUILD := $(BUILD)/core_directed
CD_START := $(CD_DIR)/crt0.S $(CD_DIR)/jc_trap.S
CD_DEPS := $(CD_START) $(CD_DIR)/link.ld $(CD_DIR)/jc_test.h
CD_CFLAGS := -march=rv64imac_zicsr_zifencei -mabi=lp64 -nostdlib -static -mcmodel=medany -I$(CD_DIR) \
  -T $(CD_DIR)/link.ld -Wl,--no-warn-rwx-segments -DJC_HART=0 -Wl,--defsym=jc_boot_address=0x80000000
CD_ISS := $(BUILD)/refmodel/jc_iss

# Hand-written programs, and those that a script of the same name writes
CD_WRITTEN := branch_nest stlf io_order fence_i_selfmod page_cross trap_load irq_load irq_once bus_err wb_err \
  bi_traffic
CD_GENERATED := alu_corners
CD_PROGRAMS := $(CD_GENERATED) $(CD_WRITTEN)
CD_ELFS := $(foreach name,$(CD_PROGRAMS),$(CD_BUILD)/$(name).elf)

# bus_err places code around its error windows
CD_LDFLAGS_bus_err := -Wl,--section-start=.errwin=0x803fffc0

$(CD_BUILD)/%.elf: $(CD_DIR)/%.S $(CD_DEPS)
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CD_CFLAGS) $(CD_LDFLAGS_$*) -o $@ $(CD_START) $<

$(CD_BUILD)/%.S: $(CD_DIR)/%.py
	@mkdir -p $(@D)
	$(PYTHON) $< --output $@

$(foreach name,$(CD_GENERATED),$(eval \
$(CD_BUILD)/$(name).elf: $(CD_BUILD)/$(name).S $(CD_DEPS) ; \
	$$(RISCV_PREFIX)gcc $(CD_CFLAGS) -o $$@ $(CD_START) $$<))

.PRECIOUS: $(CD_BUILD)/%.S

.PHONY: core-directed-programs test-core-directed-refmodel test-core-directed
core-directed-programs: $(CD_ELFS)

# bus_err's error path, run by Spike with no memory in the error windows
CD_UNMAPPED_ELF := $(CD_BUILD)/bus_err_unmapped.elf
CD_UNMAPPED_MEM := -m0x80000000:0x400000,0x80402000:0x1000000

$(CD_UNMAPPED_ELF): $(CD_DIR)/bus_err.S $(CD_DEPS)
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CD_CFLAGS) $(CD_LDFLAGS_bus_err) -DJC_WINDOWS_UNMAPPED -o $@ $(CD_START) $<

# Reference model against Spike, record by record, with the comparison of make test-refmodel
test-core-directed-refmodel: $(CD_ELFS) $(CD_ISS) $(CD_UNMAPPED_ELF)
	$(PYTHON) dv/scripts/refmodel_test.py --iss $(CD_ISS) --spike $(SPIKE) --work $(CD_BUILD)/logs $(CD_ELFS)
	@echo "test-core-directed-refmodel: bus_err with unmapped windows on Spike"
	@tohost=$$($(RISCV_PREFIX)nm $(CD_UNMAPPED_ELF) | awk '$$3 == "tohost" {print $$1}'); \
	test -n "$$tohost" || { echo "test-core-directed-refmodel: no tohost in $(CD_UNMAPPED_ELF)"; exit 1; }; \
	timeout 60 $(SPIKE) --isa=rv64imac_zicntr $(CD_UNMAPPED_MEM) -l --log-commits \
	  --log=$(CD_BUILD)/logs/bus_err_unmapped.spike.log $(CD_UNMAPPED_ELF); \
	faults=$$(grep -c 'exception trap_.*_access_fault' $(CD_BUILD)/logs/bus_err_unmapped.spike.log); \
	if grep -q "mem 0x$$tohost 0x0000000000000001$$" $(CD_BUILD)/logs/bus_err_unmapped.spike.log \
	    && [ $$faults -eq 8 ]; then \
	  echo "test-core-directed-refmodel: bus_err_unmapped: ok: 8 access faults, tohost reports pass"; \
	else \
	  echo "test-core-directed-refmodel: bus_err_unmapped: FAIL: $$faults access faults, no pass in tohost"; exit 1; \
	fi

TESTS += test-core-directed-refmodel

# Runs on the st1 core. A run is NAME:SEED:VARIANT, and its plusargs are CD_ARGS_NAME and CD_ARGS_VARIANT.
CD_TRAFFIC := +axi_jitter=20 +axi_bp=20
CD_ARGS_alu_corners :=
CD_ARGS_branch_nest :=
CD_ARGS_stlf := $(CD_TRAFFIC)
CD_ARGS_io_order := $(CD_TRAFFIC) +axi_io_lat=60 +axi_io_count_lo=0200b000 +axi_io_count_hi=0200c000
CD_ARGS_fence_i_selfmod := $(CD_TRAFFIC)
CD_ARGS_page_cross := $(CD_TRAFFIC)
CD_ARGS_trap_load := $(CD_TRAFFIC)
CD_ARGS_irq_load := $(CD_TRAFFIC) +irq_rate=400 +irq_width=60 +irq_mask=7 +mtimecmp0=3000 +mtip_width=50 \
  +mtip_period=2500
CD_ARGS_irq_once := +axi_io_lat=200 +mtimecmp0=700 +irq_mask=6
CD_ARGS_bus_err := +mtime_start=4000000000000000 +axi_slverr_lo=80400000 +axi_slverr_hi=80401000 \
  +axi_decerr_lo=80401000 +axi_decerr_hi=80402000
CD_ARGS_wb_err := +mtime_start=4000000000000000 +axi_wr_slverr_lo=80400000 +axi_wr_slverr_hi=80401000 \
  +err_irq_expect=1
CD_ARGS_bi_traffic := $(CD_TRAFFIC) +bi_rate=80 +bi_max_open=4 +bi_window=32 +bi_cold=10
CD_ARGS_plain :=
CD_ARGS_shortlat := +memlat=30 +axi_l2_lat=4
CD_ARGS_reset := +reset_traffic +axi_ready_in_reset
CD_ARGS_idle := +reset_idle=4 +reset_idle_gap=1500
CD_ARGS_inj := +inj_every=400 +inj_targets=F +memlat=30 +axi_l2_lat=4
CD_ARGS_longpulse := +mtip_period=997 +mtip_width=400 +irq_rate=300 +irq_width=600
CD_ARGS_shortpulse := +mtip_period=397 +mtip_width=30 +irq_rate=150 +irq_width=20

# alu_corners and bi_traffic, the longest programs, run at the short latencies only where their
# timing adds something: alu_corners at seed 1, and bi_traffic at seed 1 and in the resets.
CD_SHORTLAT := $(filter-out alu_corners bi_traffic,$(CD_PROGRAMS))
CD_RUNS ?= $(foreach name,$(CD_PROGRAMS),$(name):1:plain) $(foreach name,$(CD_SHORTLAT),$(name):2:shortlat) \
  irq_load:3:plain irq_load:4:plain irq_once:3:longpulse irq_once:4:shortpulse \
  bi_traffic:3:reset bi_traffic:4:reset branch_nest:5:idle bi_traffic:6:inj

# Programs whose commit log also goes to Spike: no interrupt, bus fault or reset on the core, and no SC
# that a back-invalidate may fail
CD_COSIM := alu_corners branch_nest stlf io_order fence_i_selfmod page_cross trap_load wb_err

CD_RUN_DIR := $(CD_BUILD)/run
cd_args = $(strip $(CD_ARGS_$(1)) $(CD_ARGS_$(3)) $(if $(filter plain,$(3)),+trace_log=$(CD_RUN_DIR)/$(1).plain.seed$(2).trace))
cd_case = $(1).$(3).seed$(2),$(CD_BUILD)/$(1).elf,$(2)$(if $(call cd_args,$(1),$(2),$(3)),$(comma)$(subst \
  $(space),$(comma),$(call cd_args,$(1),$(2),$(3))))
CD_CASES = $(foreach run,$(CD_RUNS),$(call cd_case,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))),$(word \
  3,$(subst :, ,$(run)))))

# Runs listed as known issues, which are reported but do not fail the target. None fails now.
CD_KNOWN ?=

TESTS += test-core-directed
COVERAGE_RUNS += core-directed-runs
COVERAGE_DATA += $(CD_RUN_DIR)

.PHONY: core-directed-runs

# The runs, then Spike on the commit logs, once per make call. A run or a comparison fails the
# target unless its run is listed in CD_KNOWN.
core-directed-runs: core-model $(CD_ELFS)
	@rm -rf $(CD_RUN_DIR)
	@mkdir -p $(CD_RUN_DIR)
	@status=0; \
	$(PYTHON) dv/scripts/core_test.py --name test-core-directed --bin $(CORE_BIN) --work $(CD_RUN_DIR) \
	  --jobs $(CORE_JOBS) --timeout $(CORE_TIMEOUT) --plusarg=+max_cycles=3000000 \
	  $(addprefix --known=,$(CD_KNOWN)) $(CD_CASES) || status=1; \
	passed=0; failed=0; known=0; \
	for name in $(CD_COSIM); do \
	  trace=$(CD_RUN_DIR)/$$name.plain.seed1.trace; \
	  if $(PYTHON) dv/scripts/cosim.py --spike $(SPIKE) --program $(CD_BUILD)/$$name.elf --log $$trace \
	      > $(CD_RUN_DIR)/$$name.cosim.log 2>&1; then \
	    passed=$$((passed + 1)); echo "test-core-directed: $$name against Spike: ok"; \
	  elif echo " $(CD_KNOWN) " | grep -q " $$name.plain.seed1 "; then \
	    known=$$((known + 1)); echo "test-core-directed: $$name against Spike: FAIL (known issue of its run)"; \
	    tail -3 $(CD_RUN_DIR)/$$name.cosim.log | sed 's/^/    /'; \
	  else \
	    failed=$$((failed + 1)); echo "test-core-directed: $$name against Spike: FAIL"; \
	    tail -3 $(CD_RUN_DIR)/$$name.cosim.log | sed 's/^/    /'; \
	  fi; \
	done; \
	echo "test-core-directed: Spike comparison: $$passed passed, $$failed failed, $$known failed with a known run"; \
	test $$failed -eq 0 || status=1; \
	echo $$status > $(CD_BUILD)/status

test-core-directed: core-directed-runs
	@test "$$(cat $(CD_BUILD)/status)" = 0
