# Loop engine unit testbench

LOOP_DIR := dv/unit/loop
LOOP_BUILD := $(or $(BUILD),build)/loop
LOOP_CFLAGS := -std=c++17 -O2 -I$(CURDIR)/dv/model -I$(CURDIR)/$(LOOP_DIR)
LOOP_MODEL_SRCS := dv/model/loop.cpp dv/model/loop_double.cpp dv/model/records.cpp
LOOP_TB_SRCS := $(LOOP_DIR)/loop_main.cpp $(LOOP_DIR)/loop_bench.cpp $(LOOP_DIR)/loop_pll.cpp
LOOP_RTL := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' rtl/olt_loop.f)
LOOP_TB_BIN := $(LOOP_BUILD)/obj_tb/Vtb_loop
LOOP_CORDIC_BIN := $(LOOP_BUILD)/obj_cordic/Volt_cordic
LOOP_MULT_BIN := $(LOOP_BUILD)/obj_mult/Vtb_loop_mult
LOOP_MULT_PARTS ?= 4
LOOP_VFLAGS := --cc --exe --build -j 2 --assert -Wno-fatal -CFLAGS "$(LOOP_CFLAGS)"

.PHONY: loop_test loop_pll_target loop_cordic loop_mult_sweep

$(LOOP_TB_BIN): $(LOOP_RTL) rtl/olt_loop.f $(LOOP_DIR)/tb_loop.sv $(LOOP_TB_SRCS) $(LOOP_DIR)/loop_bench.h \
    $(LOOP_MODEL_SRCS) dv/model/olt_model.h
	@mkdir -p $(LOOP_BUILD)
	$(VERILATOR) $(LOOP_VFLAGS) --Mdir $(LOOP_BUILD)/obj_tb -f rtl/olt_loop.f $(LOOP_DIR)/tb_loop.sv \
	  --top-module tb_loop $(abspath $(LOOP_TB_SRCS) $(LOOP_MODEL_SRCS)) -o Vtb_loop > $(LOOP_BUILD)/build_tb.log

$(LOOP_CORDIC_BIN): $(LOOP_RTL) rtl/olt_loop.f $(LOOP_DIR)/cordic_main.cpp
	@mkdir -p $(LOOP_BUILD)
	$(VERILATOR) $(LOOP_VFLAGS) --Mdir $(LOOP_BUILD)/obj_cordic -f rtl/olt_loop.f --top-module olt_cordic \
	  $(abspath $(LOOP_DIR)/cordic_main.cpp) -o Volt_cordic > $(LOOP_BUILD)/build_cordic.log

$(LOOP_MULT_BIN): $(LOOP_RTL) rtl/olt_loop.f $(LOOP_DIR)/tb_loop_mult.sv $(LOOP_DIR)/mult_main.cpp
	@mkdir -p $(LOOP_BUILD)
	$(VERILATOR) $(LOOP_VFLAGS) --Mdir $(LOOP_BUILD)/obj_mult -f rtl/olt_loop.f $(LOOP_DIR)/tb_loop_mult.sv \
	  --top-module tb_loop_mult $(abspath $(LOOP_DIR)/mult_main.cpp) -o Vtb_loop_mult \
	  > $(LOOP_BUILD)/build_mult.log

# Every operand pair, split over LOOP_MULT_PARTS processes. It runs outside loop_test because
# it takes several minutes.
loop_mult_sweep: $(LOOP_MULT_BIN)
	@set -e; step=$$((262144 / $(LOOP_MULT_PARTS))); pids=; \
	for part in $$(seq 0 $$(($(LOOP_MULT_PARTS) - 1))); do \
	  first=$$((part * step - 131072)); last=$$((first + step - 1)); \
	  $(LOOP_MULT_BIN) --a-first $$first --a-last $$last > $(LOOP_BUILD)/mult_$$part.log 2>&1 & \
	  pids="$$pids $$!"; \
	done; \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; \
	tail -n 2 -q $(LOOP_BUILD)/mult_*.log; \
	test $$status -eq 0 && echo "loop_mult_sweep: PASS" || { echo "loop_mult_sweep: FAIL" >&2; exit 1; }

loop_cordic: $(LOOP_CORDIC_BIN)
	$(LOOP_CORDIC_BIN)

loop_test: $(LOOP_TB_BIN) $(LOOP_CORDIC_BIN)
	$(LOOP_CORDIC_BIN)
	$(LOOP_TB_BIN) --test all

loop_pll_target: $(LOOP_TB_BIN)
	$(LOOP_TB_BIN) --test pll --seed 35

.PHONY: loop_test_build
loop_test_build: $(LOOP_TB_BIN) $(LOOP_CORDIC_BIN)
