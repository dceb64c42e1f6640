# Mutation runs: make mutants UNITS="dma ..."

UNITS ?= dma
MUTANT_TIMEOUT ?= 900

-include dv/mutants/build_targets.mk

.PHONY: mutants

mutants:
	@python3 dv/mutants/run.py --build $(BUILD) --timeout $(MUTANT_TIMEOUT) $(foreach u,$(UNITS),--unit $(u))
