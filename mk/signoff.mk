# Formal, mutants and the targets that wait for the integrated core

MUTANT_JOBS ?= $(shell nproc)

.PHONY: formal mutants coverage ra-sweep inject

.SECONDEXPANSION:
formal: $$(FORMAL)
	@test -n "$(strip $(FORMAL))" || { echo "formal: no proof is registered"; exit 1; }
	@echo "formal: $(words $(FORMAL)) proofs passed"

mutants:
	@$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)

# These need jc_core, which is not integrated yet
coverage ra-sweep inject:
	@echo "$@: needs the integrated core (jc_core), which does not exist yet; see doc/known_issues.rst"
	@exit 1
