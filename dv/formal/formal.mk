# Formal proofs and their simulation counterparts

FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_SEED  ?= 1
FORMAL_CYCLES ?= 200000

.PHONY: formal formal_sva

formal:
	@TMPDIR=/tmp python3 dv/formal/run_formal.py --build $(FORMAL_BUILD) --jobs 2

formal_sva:
	@TMPDIR=/tmp python3 dv/formal/run_sva.py --build $(FORMAL_BUILD)/sva --seed $(FORMAL_SEED) \
	  --cycles $(FORMAL_CYCLES)
