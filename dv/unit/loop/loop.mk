# Loop engine unit testbench

LOOP_DIR := dv/unit/loop
LOOP_BUILD := $(or $(BUILD),build)/loop
LOOP_CFLAGS := -std=c++17 -O2 -I$(CURDIR)/dv/model -I$(CURDIR)/$(LOOP_DIR)
LOOP_MODEL_SRCS := dv/model/loop.cpp dv/model/loop_double.cpp dv/model/records.cpp
LOOP_TB_SRCS := $(LOOP_DIR)/loop_main.cpp $(LOOP_DIR)/loop_bench.cpp $(LOOP_DIR)/loop_pll.cpp
LOOP_RTL := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' rtl/olt_loop.f)
LOOP_TB_BIN := $(LOOP_BUILD)/obj_tb/Vtb_loop
LOOP_CORDIC_BIN := $(LOOP_BUILD)/obj_cordic/Volt_cordic
LOOP_VFLAGS := --cc --exe --build -j 2 --assert -Wno-fatal -CFLAGS "$(LOOP_CFLAGS)"

.PHONY: loop_test loop_pll_target loop_cordic

$(LOOP_TB_BIN): $(LOOP_RTL) rtl/olt_loop.f $(LOOP_DIR)/tb_loop.sv $(LOOP_TB_SRCS) $(LOOP_DIR)/loop_bench.h \
    $(LOOP_MODEL_SRCS) dv/model/olt_model.h
	@mkdir -p $(LOOP_BUILD)
	$(VERILATOR) $(LOOP_VFLAGS) --Mdir $(LOOP_BUILD)/obj_tb -f rtl/olt_loop.f $(LOOP_DIR)/tb_loop.sv \
	  --top-module tb_loop $(abspath $(LOOP_TB_SRCS) $(LOOP_MODEL_SRCS)) -o Vtb_loop > $(LOOP_BUILD)/build_tb.log

$(LOOP_CORDIC_BIN): $(LOOP_RTL) rtl/olt_loop.f $(LOOP_DIR)/cordic_main.cpp
	@mkdir -p $(LOOP_BUILD)
	$(VERILATOR) $(LOOP_VFLAGS) --Mdir $(LOOP_BUILD)/obj_cordic -f rtl/olt_loop.f --top-module olt_cordic \
	  $(abspath $(LOOP_DIR)/cordic_main.cpp) -o Volt_cordic > $(LOOP_BUILD)/build_cordic.log

loop_cordic: $(LOOP_CORDIC_BIN)
	$(LOOP_CORDIC_BIN)

loop_test: $(LOOP_TB_BIN) $(LOOP_CORDIC_BIN)
	$(LOOP_CORDIC_BIN)
	$(LOOP_TB_BIN) --test all

loop_pll_target: $(LOOP_TB_BIN)
	$(LOOP_TB_BIN) --test pll --seed 35

.PHONY: loop_test_build
loop_test_build: $(LOOP_TB_BIN) $(LOOP_CORDIC_BIN)
