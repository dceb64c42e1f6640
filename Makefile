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
	  top=$${b%%:*}; f=$${b#*:}; \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $$f --top-module $$top; \
	  echo "lint: slang $$top"; \
	  $(SLANG) -q -f $$f --top $$top; \
	done

# The enable latch of a clock gate is the only intended latch
elab:
	@set -e; mkdir -p $(BUILD)/elab; for b in $(ELAB_TOPS); do \
	  top=$${b%%:*}; f=$${b#*:}; \
	  echo "elab: yosys $$top"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$top.log -p "read_slang -DSYNTHESIS -f $$f --top $$top; \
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
