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

MACRO_MODELS := $(sort $(wildcard dv/macros/*.v))
LINT_WAIVERS := rtl/lint/verilator.vlt
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall -Irtl/include $(LINT_WAIVERS)
SLANG_LINT = $(SLANG) -Irtl/include --error-limit=20 -Werror

include tools/flow.mk
include $(sort $(wildcard mk/*.mk))

.PHONY: all lint elab test
all: lint test elab

# Each unit top, with one and two harts where it is parameterized by harts
lint:
	@set -e; for u in $(UNITS); do \
	  for h in $(if $(filter $$u,$(HARTED_UNITS)),1 2,0); do :; done; \
	  harts="0"; case " $(HARTED_UNITS) " in *" $$u "*) harts="1 2";; esac; \
	  for h in $$harts; do \
	    g=""; [ $$h = 0 ] || g="-GNUM_HARTS=$$h"; \
	    echo "lint: $$u $$g (verilator)"; \
	    $(VERILATOR_LINT) --top-module $$u $$g -F rtl/$$u/$$u.f $(MACRO_MODELS); \
	    echo "lint: $$u $$g (slang)"; \
	    $(SLANG_LINT) --top $$u $$g -F rtl/$$u/$$u.f $(MACRO_MODELS) -q; \
	  done; \
	done
	@echo "lint: passed for $(words $(UNITS)) units"

elab:
	@set -e; for u in $(UNITS); do \
	  harts="0"; case " $(HARTED_UNITS) " in *" $$u "*) harts="1 2";; esac; \
	  for h in $$harts; do \
	    g=""; [ $$h = 0 ] || g="-G NUM_HARTS=$$h"; \
	    echo "elab: $$u $$g"; \
	    $(ELAB_CHECK) $(ELAB_TRUSTED) --top $$u $$g -I rtl/include -F rtl/$$u/$$u.f; \
	  done; \
	done
	@echo "elab: passed for $(words $(UNITS)) units"

test: $(TESTS)
	@echo "test: $(words $(TESTS)) targets passed"
