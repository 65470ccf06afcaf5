# Jicin-SMT build, test and sign-off targets

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

VARIANT ?= smt2
BUILD ?= build
SEED ?= 1
MEMLAT ?= 300

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3

ifeq ($(VARIANT),st1)
NUM_HARTS := 1
else
NUM_HARTS := 2
endif

# Filled in by the fragments under mk/
TESTS :=
UNITS :=
HARTED_UNITS :=
FORMAL :=
FULL_TARGETS :=

# Verilator's C++ compiles go through ccache where it is installed, so that its runtime library
# is compiled once for all the unit, top-level and mutant builds. The mutants' copies inherit
# the cache folder of the tree that started them.
OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR SLIM

# SLIM=1, which bash .ci/run sets, keeps the build folder small: a Verilator build keeps only its
# executable once it is linked, and the other targets drop what they no longer read
SLIM ?=
# Keep only the executable $(2) of the Verilator build folder $(1) under SLIM=1
vlt_slim = $(if $(filter 1,$(SLIM)),find $(1) -mindepth 1 -maxdepth 1 ! -name $(2) -exec rm -rf {} +,:)

MACRO_MODELS := $(sort $(wildcard dv/macros/*.v))
LINT_WAIVERS := rtl/lint/verilator.vlt
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall -Irtl/include $(LINT_WAIVERS)
SLANG_LINT = $(SLANG) -Irtl/include --error-limit=20 -Werror

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk
include $(sort $(wildcard mk/*.mk))

.PHONY: all lint elab test
all: lint test elab

# A unit's file list and the hart counts it is built with
unit_flist = $(or $($(1)_FLIST),rtl/$(1)/$(1).f)
unit_harts = $(if $(filter $(1),$(HARTED_UNITS)),1 2,0)
unit_param = $(if $(filter 0,$(2)),,-GNUM_HARTS=$(2))

# Each unit top, with one and two harts where it is parameterized by harts. Each unit is a
# target of its own, so that make -j checks several units at once.
.PHONY: $(addprefix lint-,$(UNITS)) $(addprefix elab-,$(UNITS))
lint: $(addprefix lint-,$(UNITS))
	@echo "lint: passed for $(words $(UNITS)) units"

$(addprefix lint-,$(UNITS)): lint-%:
	@set -e; $(foreach h,$(call unit_harts,$*), \
	  echo "lint: $* $(call unit_param,$*,$(h)) (verilator)"; \
	  $(VERILATOR_LINT) --top-module $* $(call unit_param,$*,$(h)) -F $(call unit_flist,$*) $(MACRO_MODELS); \
	  echo "lint: $* $(call unit_param,$*,$(h)) (slang)"; \
	  $(SLANG_LINT) --top $* $(call unit_param,$*,$(h)) -F $(call unit_flist,$*) $(MACRO_MODELS) -q;)

elab: $(addprefix elab-,$(UNITS))
	@echo "elab: passed for $(words $(UNITS)) units"

$(addprefix elab-,$(UNITS)): elab-%:
	@set -e; $(foreach h,$(call unit_harts,$*), \
	  echo "elab: $* $(call unit_param,$*,$(h))"; \
	  $(ELAB_CHECK) $(ELAB_TRUSTED) --top $* $(subst -G,-G ,$(call unit_param,$*,$(h))) -I rtl/include \
	    -F $(call unit_flist,$*);)

test: $(TESTS)
	@echo "test: $(words $(TESTS)) targets passed"

# make test with every seed and pair of the top-level lists, then the longer lists that make test
# leaves out. FULL_TARGETS is filled in by the fragments under mk/.
FULL_LISTS = CORE_PROGRAMS="$(CORE_PROGRAMS_FULL)" CORE_RAND_SEEDS="$(RANDPROG_SEEDS)" CORE_RANDPRIV_SEEDS="$(RANDPRIV_SEEDS)" \
  FP_CORE_SEEDS="$(FP_CORE_SEEDS_FULL)" FP_SMT2_PAIRS="$(FP_SMT2_PAIRS_FULL)"
.PHONY: test-full
test-full:
	@status=0; $(MAKE) --no-print-directory test $(FULL_LISTS) || status=1; \
	  for target in $(FULL_TARGETS); do $(MAKE) --no-print-directory $$target || status=1; done; \
	  exit $$status

# make ci is what bash .ci/run makes: make test, formal, lint, elab and mutants in one make -j
# call. make starts targets in the order in which it meets them and finds a free job, so the
# order below decides when each starts. While the two top-level models build, the unit tests and
# the reference model's tests fill the cores. Once both models are built, the top-level runs of
# CI_FIRST start, the longest first, then make mutants, whose proofs take long, and make
# formal, then the other top-level runs, longest first, and lint and elaboration. Under make
# ci alone, every top-level run, the mutants, the proofs, lint and elaboration wait for both
# models, so that a run of the model built first cannot take a job ahead of that order.
CI_FIRST ?= core-directed-runs core-fp-st1 core-runs core-smt2-runs
CI_NEXT ?= ra-runs fence-iso-runs bi-progress-smt2-runs bi-progress-runs faults-smt2-runs mem-runs ra-smt2-runs \
  bus-errs-smt2-runs bus-errs-runs faults-runs test-inject test-smt-litmus test-smt-isolation
.PHONY: ci
ci: $(CI_FIRST) mutants formal $(CI_NEXT) test lint elab
	@echo "ci: make test, formal, lint, elab and mutants passed"

ifneq ($(filter ci,$(MAKECMDGOALS)),)
$(sort $(CI_FIRST) $(CI_NEXT) $(COVERAGE_RUNS) core-fp-st1 core-fp-smt2) mutants $(FORMAL) $(addprefix lint-,$(UNITS)) \
  $(addprefix elab-,$(UNITS)): | core-model core-model-smt2
endif
