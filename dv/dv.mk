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

SIM_CFLAGS := -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -I$(CURDIR)/sw
SIM_VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --output-groups 0 --top-module tb_top -Mdir $(SIM_DIR)/obj -o olt_sim \
  -CFLAGS "$(SIM_CFLAGS)" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

.PHONY: sim tb_selftest latency_target meas_target

sim: $(SIM_BIN)

$(SIM_BIN): $(TB_SRCS) $(TB_HDRS) $(MODEL_SRCS) $(MODEL_HDRS) dv/tb/tb_top.sv $(RTL_SRCS)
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

latency_target: $(SIM_BIN)
	$(SIM_BIN) --test top_all96 --seed $(SEED)

meas_target: $(SIM_BIN)
	$(SIM_BIN) --test top_meas_latency --seed $(SEED)

# Harness against the reference model behind the pins, for checking the harness itself
MODEL_SIM_SRCS := $(filter-out dv/tb/dut_bench.cpp dv/tb/selftest.cpp,$(wildcard dv/tb/*.cpp)) $(MODEL_SRCS)

$(SIM_DIR)/olt_sim_model: $(MODEL_SIM_SRCS) $(TB_HDRS) $(MODEL_HDRS)
	@mkdir -p $(SIM_DIR)
	g++ -O2 -std=c++17 -DOLT_MODEL_BENCH -Idv/tb -Idv/model -Isw -o $@ $(MODEL_SIM_SRCS)

.PHONY: sim_model
sim_model: $(SIM_DIR)/olt_sim_model

# Tests too long for the CI budget, run on demand
.PHONY: test_long
test_long:
	@python3 dv/run_tests.py --build $(BUILD) --suite suite_long.txt --seed $(SEED) --wall-limit 3600
