# Front-end unit tests

DFE_BUILD := $(BUILD)/dfe
DFE_SIM := $(DFE_BUILD)/obj/tb_dfe
DFE_RTL := rtl/olt_dfe.f $(wildcard rtl/dfe/*.sv)

.PHONY: dfe_test dfe_notch_check dfe_test_build

# dfe_test and dfe_notch_check can start together on two test workers, so the build holds a lock
$(DFE_SIM): $(DFE_RTL) dv/unit/dfe/tb_dfe.cpp
	@mkdir -p $(DFE_BUILD)
	flock $(DFE_BUILD)/.build.lock $(VERILATOR) --cc --exe --build -j 2 --assert -O2 -CFLAGS -O1 \
	  --x-assign unique --x-initial unique -Mdir $(DFE_BUILD)/obj -o tb_dfe \
	  -f rtl/olt_dfe.f dv/unit/dfe/tb_dfe.cpp --top-module olt_dfe > $(DFE_BUILD)/build.log

dfe_test: $(DFE_SIM)
	@echo "dfe_test: sine table against its generator"
	@python3 dv/unit/dfe/sine_table.py $(DFE_BUILD)/olt_dfe_sine.sv > /dev/null
	@diff -u rtl/dfe/olt_dfe_sine.sv $(DFE_BUILD)/olt_dfe_sine.sv
	@python3 dv/unit/dfe/run_dfe_test.py --sim $(DFE_SIM) --build $(DFE_BUILD) --seed $(SEED)

dfe_notch_check: $(DFE_SIM)
	@python3 dv/unit/dfe/notch_check.py --sim $(DFE_SIM) --build $(DFE_BUILD)

dfe_test_build: $(DFE_SIM)
