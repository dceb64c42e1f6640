# Mutation runs: make mutants UNITS="dma ..."

UNITS ?= dma dfe platform loop acq track
MUTANT_TIMEOUT ?= 900
MUTANT_JOBS ?= 1

-include dv/mutants/build_targets.mk

.PHONY: mutants

mutants:
	@python3 dv/mutants/run.py --build $(BUILD) --timeout $(MUTANT_TIMEOUT) --jobs $(MUTANT_JOBS) $(foreach u,$(UNITS),--unit $(u))
