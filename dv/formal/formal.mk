# Formal proofs and their simulation counterparts

FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_SEED  ?= 1
FORMAL_CYCLES ?= 200000
FORMAL_OWN_RUNS ?=

.PHONY: formal formal_proofs formal_unit_sva formal_sva formal_handoff

formal: formal_proofs formal_unit_sva

formal_proofs:
	@TMPDIR=/tmp python3 dv/formal/run_formal.py --build $(FORMAL_BUILD) --jobs 2

# The DMA and platform runs are read from the record of make test unless FORMAL_OWN_RUNS=1
formal_unit_sva:
	@python3 dv/formal/run_unit_sva.py --build $(FORMAL_BUILD)/unit_sva --seed $(FORMAL_SEED) \
	  --test-build $(BUILD) $(if $(filter 1,$(FORMAL_OWN_RUNS)),--own-runs)

formal_handoff:
	@TMPDIR=/tmp python3 dv/formal/run_formal.py --build $(FORMAL_BUILD) --jobs 2 olt_handoff
	@python3 dv/formal/run_unit_sva.py --build $(FORMAL_BUILD)/unit_sva --bench handoff \
	  --seed $(FORMAL_SEED)

formal_sva:
	@TMPDIR=/tmp python3 dv/formal/run_sva.py --build $(FORMAL_BUILD)/sva --seed $(FORMAL_SEED) \
	  --cycles $(FORMAL_CYCLES)
