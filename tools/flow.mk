# Commands of the synthesis, simulation, place-and-route and equivalence tools

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

# Simulation: FILES and TOP given by the caller, seed by SEED
POPPY_SIM = $(POPPY) sim
POPPY_RANDOM_STATE = --two-state=random:$(SEED)
# Random start state for one module only: $(call POPPY_RANDOM_PART,MODULE)
POPPY_RANDOM_PART = --two-state=random:$(SEED) --two-state-module $(1)

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CHECK = $(GATESYN) lint --rules chip --no-latches
ELAB_TRUSTED = $(foreach m,$(MACRO_MODELS),--ours $(m))
