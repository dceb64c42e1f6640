# Top-level Verilator harness and test runner

SIM_DIR   := $(BUILD)/sim
SIM_BIN   := $(BUILD)/olt_sim
SIM_FLIST := rtl/olt.f

TB_HDRS      := $(wildcard dv/tb/*.h)
TB_SRCS      := $(filter-out dv/tb/selftest.cpp dv/tb/model_bench.cpp,$(wildcard dv/tb/*.cpp))
MODEL_SRCS   := $(wildcard dv/model/*.cpp)
MODEL_HDRS   := $(wildcard dv/model/*.h)
SELFTEST_SRCS := dv/tb/selftest.cpp dv/tb/env.cpp dv/tb/apb_driver.cpp dv/tb/axi_memory.cpp
RTL_SRCS     := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*.svh rtl/*.f)

# Design threads; set SIM_THREADS=2 where a core is spare beside each test job
SIM_THREADS ?= 1
SIM_THREAD_FLAGS := $(if $(filter-out 1,$(SIM_THREADS)),--threads $(SIM_THREADS) --threads-dpi none)

# Keep the optimization levels out of CFLAGS, which follow OPT_SLOW on the compile line and would override it.
# The run-once code, mostly the coverage point table, is compiled at -O0 because at -O2 that table alone
# takes minutes
SIM_OPT := OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2

# Top-level parameters of the design as name=value, empty for the full size. Each flag is double-quoted
# because a sized value such as 64'hFFFF15A0 carries a single quote.
SIM_PARAMS ?=
SIM_PARAM_FLAGS := $(foreach param,$(SIM_PARAMS),"-G$(param)")

# Rebuild when the thread count, the optimization levels or the parameters change
SIM_CONFIG := threads=$(SIM_THREADS) $(SIM_OPT) $(SIM_PARAMS)
$(shell mkdir -p $(SIM_DIR) && (echo "$(SIM_CONFIG)" | cmp -s - $(SIM_DIR)/config || echo "$(SIM_CONFIG)" > $(SIM_DIR)/config))

SIM_CFLAGS := -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -I$(CURDIR)/sw
SIM_VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique $(SIM_THREAD_FLAGS) $(SIM_PARAM_FLAGS) \
  -Wno-fatal -Wno-lint -Wno-style --output-groups 0 --top-module tb_top -Mdir $(SIM_DIR)/obj -o olt_sim \
  -CFLAGS "$(SIM_CFLAGS)" -MAKEFLAGS "$(SIM_OPT)"

.PHONY: sim tb_selftest latency_target meas_target open_sky_scenario

sim: $(SIM_BIN)

$(SIM_BIN): $(TB_SRCS) $(TB_HDRS) $(MODEL_SRCS) $(MODEL_HDRS) dv/tb/tb_top.sv $(RTL_SRCS) $(SIM_DIR)/config
	@if [ ! -f $(SIM_FLIST) ]; then \
	  echo "sim: $(SIM_FLIST) does not exist, the top level does not elaborate yet"; exit 1; fi
	@mkdir -p $(SIM_DIR)
	@echo "sim: verilating olt_top with the testbench"
	$(VERILATOR) $(SIM_VFLAGS) -f $(SIM_FLIST) dv/tb/tb_top.sv \
	  $(addprefix $(CURDIR)/,$(TB_SRCS) $(MODEL_SRCS)) > $(SIM_DIR)/build.log 2>&1 || \
	  { tail -n 40 $(SIM_DIR)/build.log; exit 1; }
	cp $(SIM_DIR)/obj/olt_sim $(SIM_BIN)

# Testbench pieces on their own, without the design
$(SIM_DIR)/olt_selftest: $(SELFTEST_SRCS) $(TB_HDRS)
	@mkdir -p $(SIM_DIR)
	g++ -O2 -std=c++17 -Wall -o $@ $(SELFTEST_SRCS)

tb_selftest: $(SIM_DIR)/olt_selftest
	$(SIM_DIR)/olt_selftest --seed $(SEED)

open_sky_scenario: $(SIM_BIN)
	$(SIM_BIN) --scenario open_sky --sats 24 --ms 10 --seed $(SEED)

latency_target: $(SIM_BIN)
	$(SIM_BIN) --test top_all96 --seed $(SEED)

meas_target: $(SIM_BIN)
	$(SIM_BIN) --test top_meas_latency --seed $(SEED)

# One channel end to end on the reduced design (one lane, 64 cells), in a build folder of its own
REDUCED_PARAMS ?= Lanes=1 Cells=64
REDUCED_BUILD  ?= $(BUILD)/reduced

.PHONY: top_track_reduced
top_track_reduced:
	@$(MAKE) --no-print-directory BUILD=$(REDUCED_BUILD) SIM_PARAMS="$(REDUCED_PARAMS)" sim
	@echo "top_track_reduced: top_track seed $(SEED) with $(REDUCED_PARAMS)"
	$(REDUCED_BUILD)/olt_sim --test top_track --seed $(SEED)

# Time base carry on a build whose count starts 60,000 frames (0.72 million cycles) before the carry
# into COUNT_HI, in a build folder of its own
CARRY_PARAMS ?= CountStart=64'hFFFF15A0
CARRY_BUILD  ?= $(BUILD)/carry

.PHONY: top_count_carry
top_count_carry:
	@$(MAKE) --no-print-directory BUILD=$(CARRY_BUILD) SIM_PARAMS="$(CARRY_PARAMS)" sim
	@echo "top_count_carry: seed $(SEED) with $(CARRY_PARAMS)"
	$(CARRY_BUILD)/olt_sim --test top_count_carry --seed $(SEED)

# Harness against the reference model behind the pins, for checking the harness itself
MODEL_SIM_SRCS := $(filter-out dv/tb/dut_bench.cpp dv/tb/selftest.cpp,$(wildcard dv/tb/*.cpp)) $(MODEL_SRCS)

$(SIM_DIR)/olt_sim_model: $(MODEL_SIM_SRCS) $(TB_HDRS) $(MODEL_HDRS)
	@mkdir -p $(SIM_DIR)
	g++ -O2 -std=c++17 -DOLT_MODEL_BENCH -Idv/tb -Idv/model -Isw -o $@ $(MODEL_SIM_SRCS)

.PHONY: sim_model
sim_model: $(SIM_DIR)/olt_sim_model

# Parallel test runs, read by dv/run_tests.py from the environment
TEST_JOBS ?= 2
export TEST_JOBS

# Runs too long for the CI budget, on demand
.PHONY: test_long acq_cold_scenario
test_long:
	@python3 dv/run_tests.py --build $(BUILD) --suite suite_long.txt --wall-limit 14400

acq_cold_scenario: $(SIM_BIN)
	$(SIM_BIN) --scenario acq_cold --prn 1-8 --cn0 40 --seed $(SEED)

# Coverage build of the harness: line and branch points of the RTL and the cover properties
COV_DIR := $(BUILD)/coverage
COV_BIN := $(COV_DIR)/olt_sim
COV_VFLAGS := $(subst -Mdir $(SIM_DIR)/obj,-Mdir $(COV_DIR)/obj,$(SIM_VFLAGS)) --coverage-line --coverage-user

COV_POINTS := dv/coverage/olt_top_cover.sv

$(COV_BIN): $(TB_SRCS) $(TB_HDRS) $(MODEL_SRCS) $(MODEL_HDRS) dv/tb/tb_top.sv $(COV_POINTS) $(RTL_SRCS) $(SIM_DIR)/config
	@mkdir -p $(COV_DIR)
	@echo "coverage: verilating olt_top with line, branch and user coverage"
	$(VERILATOR) $(COV_VFLAGS) -f $(SIM_FLIST) dv/tb/tb_top.sv $(COV_POINTS) \
	  $(addprefix $(CURDIR)/,$(TB_SRCS) $(MODEL_SRCS)) > $(COV_DIR)/build.log 2>&1 || \
	  { tail -n 40 $(COV_DIR)/build.log; exit 1; }
	cp $(COV_DIR)/obj/olt_sim $(COV_BIN)

.PHONY: sim_coverage
sim_coverage: $(COV_BIN)

# Short top-level tests of the tracking engine as test:seed, the catching test of its mutants. The mutant
# runner passes the cases that reach a row's line in TRACK_CASES and --stop-on-error in SIM_ARGS.
TRACK_CASES ?= top_go96:1 top_arm96:1 top_stop_go:1 top_epoch_idle:1 corner_arm_boundary:1 top_memcode_start:1 \
  top_memcode_rewind:1 top_track:3
SIM_ARGS ?=
.PHONY: track_test track_test_build
track_test_build: $(SIM_BIN)

track_test: $(SIM_BIN)
	@set -e; for c in $(TRACK_CASES); do \
	  echo "track_test: $${c%%:*} seed $${c#*:}"; \
	  $(SIM_BIN) --test $${c%%:*} --seed $${c#*:} $(SIM_ARGS); \
	done

# Correlator loss of an adapting notch section with no tone, from the model's front end
NOTCH_LOSS_BIN := $(SIM_DIR)/notch_loss

$(NOTCH_LOSS_BIN): dv/scripts/notch_loss.cpp $(MODEL_LIB)
	@mkdir -p $(SIM_DIR)
	g++ -O2 -std=c++17 -Idv/model -o $@ dv/scripts/notch_loss.cpp $(MODEL_LIB)

.PHONY: notch_loss
notch_loss: $(NOTCH_LOSS_BIN)
	python3 dv/scripts/notch_loss.py --tool $(NOTCH_LOSS_BIN) --seed $(SEED)

# C/N0 budget of the band-1 jammer scenario, stage by stage on the model, outside CI. BUDGET_ARGS passes other
# front-end settings, such as --thresh 768.
JAMMER_BUDGET_BIN := $(SIM_DIR)/jammer_budget

$(JAMMER_BUDGET_BIN): dv/scripts/jammer_budget.cpp dv/scripts/jammer_scenario.h dv/scripts/moment_cn0.h $(MODEL_LIB)
	@mkdir -p $(SIM_DIR)
	g++ -O2 -std=c++17 -Idv/model -o $@ dv/scripts/jammer_budget.cpp $(MODEL_LIB)

.PHONY: jammer_budget
jammer_budget: $(JAMMER_BUDGET_BIN)
	$(JAMMER_BUDGET_BIN) --seed $(SEED) $(BUDGET_ARGS)

# Closed-loop tracking loss on the model against the loss that the configured loop bandwidths give, first without
# interference, then in the band-1 jammer scenario, outside CI. LOSS_ARGS passes other settings, such as --ms 1000.
LOOP_LOSS_BIN := $(SIM_DIR)/loop_loss

$(LOOP_LOSS_BIN): dv/scripts/loop_loss.cpp dv/scripts/jammer_scenario.h dv/scripts/moment_cn0.h $(MODEL_LIB)
	@mkdir -p $(SIM_DIR)
	g++ -O2 -std=c++17 -Idv/model -o $@ dv/scripts/loop_loss.cpp $(MODEL_LIB)

.PHONY: loop_loss
loop_loss: $(LOOP_LOSS_BIN)
	$(LOOP_LOSS_BIN) --seed $(SEED) --cw 0 --pulses 0 $(LOSS_ARGS)
	$(LOOP_LOSS_BIN) --seed $(SEED) $(LOSS_ARGS)

# Two-tone settling of the notch cascade in NumPy, outside CI. NOTCH_ARGS passes other cases to the script.
.PHONY: notch_two_tone
notch_two_tone:
	python3 dv/scripts/notch_two_tone.py --seed $(SEED) $(NOTCH_ARGS)

# Cold C/A searches through the model's front end and acquisition grid, without the design. TRIALS seeds from SEED,
# with REQ_THRESH, if set, written before the searches.
TRIALS ?= 20
ACQ_FRONT_BIN := $(SIM_DIR)/acq_front_trials

$(ACQ_FRONT_BIN): dv/scripts/acq_front_trials.cpp $(MODEL_LIB)
	@mkdir -p $(SIM_DIR)
	g++ -O2 -std=c++17 -Idv/model -o $@ dv/scripts/acq_front_trials.cpp $(MODEL_LIB)

.PHONY: acq_front_trials
acq_front_trials: $(ACQ_FRONT_BIN)
	$(ACQ_FRONT_BIN) --first $(SEED) --trials $(TRIALS) $(if $(REQ_THRESH),--thresh $(REQ_THRESH))
