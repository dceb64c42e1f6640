# Olot-GNSS build, lint, elaboration and tests

SHELL := /bin/bash
export TMPDIR := /tmp

BUILD  ?= build
T      ?=
SEED   ?= 1
VERILATOR ?= verilator
YOSYS  ?= yosys
SLANG  ?= slang

# Share one compiler cache between the Verilator builds and the mutant copies, whose generated sources
# differ from the original only in the mutated module
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
endif

# Shipped builds as top:filelist
include rtl/builds.mk

ELAB_TOPS ?= $(BUILDS)

.PHONY: all lint elab test sim coverage clean

# Testbench, unit testbench and synthesis fragments
-include dv/model/model.mk
-include dv/dv.mk
-include dv/unit/loop/loop.mk
-include dv/unit/dma/dma.mk
-include dv/unit/platform/platform.mk
-include dv/unit/acq/acq.mk
-include dv/unit/dfe/dfe.mk
-include syn/syn.mk
-include syn/gates.mk
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk

all: lint elab test

lint:
	@set -e; for b in $(BUILDS); do \
	  top=$${b%%:*}; f=$${b#*:}; params=""; \
	  case $$f in *:*) params=$${f#*:}; f=$${f%%:*} ;; esac; \
	  vopts=""; sopts=""; for p in $${params//,/ }; do vopts="$$vopts -G$$p"; sopts="$$sopts -G $$p"; done; \
	  echo "lint: verilator $$top $$params"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $$f --top-module $$top $$vopts; \
	  echo "lint: slang $$top $$params"; \
	  $(SLANG) -q -f $$f --top $$top $$sopts; \
	done

# The enable latch of a clock gate is the only intended latch
elab:
	@set -e; mkdir -p $(BUILD)/elab; for b in $(ELAB_TOPS); do \
	  top=$${b%%:*}; f=$${b#*:}; params=""; \
	  case $$f in *:*) params=$${f#*:}; f=$${f%%:*} ;; esac; \
	  sopts=""; for p in $${params//,/ }; do sopts="$$sopts -G $$p"; done; \
	  echo "elab: yosys $$top $$params"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$top$${params:+_$${params//[=,]/_}}.log -p "read_slang -DSYNTHESIS -f $$f --top $$top$$sopts; \
	    hierarchy -check -top $$top; proc; \
	    flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch %u t:\$$dlatchsr %u w:*_gate.en_latched %ci1 %d; \
	    check -assert -noinit"; \
	done

test:
	@python3 dv/run_tests.py --build $(BUILD) $(if $(T),--test $(T)) --seed $(SEED)

# Line, branch and cover-point coverage over the CI suite; with COVERAGE=1 it reports on the data that
# make test COVERAGE=1 left
coverage:
	@python3 dv/coverage/run_coverage.py --build $(BUILD) --jobs $(TEST_JOBS) $(if $(filter 1,$(COVERAGE)),--skip-run)

clean:
	rm -rf $(BUILD)
