# Formal, mutants and the targets that wait for the integrated core

MUTANT_JOBS ?= $(shell nproc)

# test-jc_iq alone took 22 minutes on a loaded 8-core machine
MUTANT_TIMEOUT ?= 2400

.PHONY: formal mutants coverage ra-sweep pnr pnr-table

.SECONDEXPANSION:
formal: $$(FORMAL)
	@test -n "$(strip $(FORMAL))" || { echo "formal: no proof is registered"; exit 1; }
	@echo "formal: $(words $(FORMAL)) proofs passed"

# Rows that have no verdict yet, each listed in the known issues with its reason
MUTANT_KNOWN ?=

# Waived rows whose fault stalls the simulator in zero simulated time. They are not simulated,
# and their waiver holds only while the elaboration check refuses the mutated line.
MUTANT_STALL ?= M24

# Rows and tests that start first, the longest first. M19 runs test-jc_rob and then its two proofs.
MUTANT_FIRST ?= M19 test-jc_iq test-jc_lsu test-jc_dc test-jc_rob test-jc_ren

# Each row's copy of the tree is removed once its verdict is written, but for its logs and
# proof scripts; MUTANT_KEEP_TREES=1 keeps the copies
MUTANT_KEEP_TREES ?=

mutants:
	@$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(filter 1,$(MUTANT_KEEP_TREES)),--keep-trees) \
	  --known "$(subst $(space),$(comma),$(strip $(MUTANT_KNOWN)))" \
	  --stall "$(subst $(space),$(comma),$(strip $(MUTANT_STALL)))" \
	  --first "$(subst $(space),$(comma),$(strip $(MUTANT_FIRST)))"

# Line and branch coverage of the RTL over the top-level runs. Other top-level test targets
# add their run target to COVERAGE_RUNS and the folder of their coverage data to COVERAGE_DATA.
COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_TARGET ?= 90

# Planned cover points that no run of make test hits, each listed in the known issues with its reason
COVER_KNOWN ?= cp_ra_useless_eighth cp_br_resolve_after_exit cp_rst_first_axi cp_rst_first_bi cp_bi_wb_pending \
  cp_parity_tlb cp_bus_err_pf cp_apb_slverr
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_RUNS += core-runs
COVERAGE_DATA += $(CORE_BUILD)/logs

coverage: $$(COVERAGE_RUNS)
	@mkdir -p $(COVERAGE_BUILD)
	@ls $(addsuffix /*.dat,$(COVERAGE_DATA)) > /dev/null 2>&1 || { echo "coverage: no run wrote coverage data"; exit 1; }
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $(wildcard $(addsuffix /*.dat,$(COVERAGE_DATA)))
	@$(VERILATOR_COVERAGE) --annotate-min 1 --write-info $(COVERAGE_BUILD)/merged.info $(COVERAGE_BUILD)/merged.dat
	@echo "coverage: $(words $(wildcard $(addsuffix /*.dat,$(COVERAGE_DATA)))) runs merged"
	@$(PYTHON) dv/scripts/coverage_report.py --info $(COVERAGE_BUILD)/merged.info --data $(COVERAGE_BUILD)/merged.dat \
	  --plan doc/verification_plan.rst --target $(COVERAGE_TARGET) \
	  --known "$(subst $(space),$(comma),$(strip $(COVER_KNOWN)))"
	@test "$$(cat $(CORE_BUILD)/status)" = 0 || { echo "coverage: test-core has failing runs"; exit 1; }

# Runahead on and off through RA_CTRL, st1 at the targets' latencies, with no backpressure
RA_SWEEP_BUILD = $(BUILD)/ra-sweep
RA_SWEEP_GAIN = hashprobe listwalk
RA_SWEEP_COST = intkernel compute

ra-sweep: core-model $$(CORE_ELFS)
	@$(PYTHON) dv/scripts/ra_sweep.py --bin $(CORE_BIN) --work $(RA_SWEEP_BUILD) --jobs $(CORE_JOBS) \
	  --plusarg=+memlat=300 --plusarg=+axi_l2_lat=14 --plusarg=+max_cycles=20000000 \
	  $(foreach n,$(RA_SWEEP_GAIN),--gain=$(n)=$(CASES_BUILD)/hart0/$(n).elf) \
	  $(foreach n,$(RA_SWEEP_COST),--cost=$(n)=$(CASES_BUILD)/hart0/$(n).elf)

# Layout unit by unit from one config and one SDC, then the table of results. The core is
# too large to lay out whole, so each unit is synthesized, placed, routed and checked alone.
PNR_UNITS ?= jc_ra jc_ex jc_biu jc_bp jc_fp jc_ren jc_mmu jc_rob jc_fe jc_lsu jc_dc jc_iq

pnr:
	@failed=; $(foreach u,$(PNR_UNITS), \
	  $(MAKE) --no-print-directory pnr-unit-$(u) || failed="$$failed $(u)";) \
	$(MAKE) --no-print-directory pnr-table || failed="$$failed table"; \
	test -z "$$failed" || { echo "pnr: failed:$$failed"; exit 1; }

pnr-table:
	@$(PYTHON) syn/pnr_table.py --build $(BUILD)/pnr $(PNR_UNITS)

# Deliberate test bugs in copies of jc_ra, each run against the runs of make test-ra. Faults
# listed here are known not to be caught; see the known issues. P4: no run of make test-ra
# reaches a decision on a marked MSHR, so a filter that never blocks is not seen.
PLANTED_UNCAUGHT ?= P4
PLANTED_JOBS ?= 2

.PHONY: planted-ra
planted-ra:
	@$(PYTHON) dv/planted/run.py --build $(BUILD)/planted --jobs $(PLANTED_JOBS) \
	  --uncaught "$(subst $(space),$(comma),$(strip $(PLANTED_UNCAUGHT)))"
