# Mutation runs: make mutants UNITS="dma ..." [MUTANT_IDS="26 31"]

UNITS ?= dma dfe platform loop acq track
MUTANT_IDS ?=
MUTANT_TIMEOUT ?= 900
MUTANT_JOBS ?= 1

-include dv/mutants/build_targets.mk

.PHONY: mutants

mutants:
	@python3 dv/mutants/run.py --build $(BUILD) --timeout $(MUTANT_TIMEOUT) --jobs $(MUTANT_JOBS) --slang $(SLANG) \
	  $(foreach u,$(UNITS),--unit $(u)) $(foreach i,$(MUTANT_IDS),--id $(i))
