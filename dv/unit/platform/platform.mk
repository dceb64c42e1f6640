# Register file, time base and code SRAM testbench

PLATFORM_BUILD := $(BUILD)/platform/tb
PLATFORM_SIM := $(PLATFORM_BUILD)/olt_platform_tb
PLATFORM_RTL := $(shell grep -hv '^[+-]' rtl/common.f rtl/olt_regs.f) rtl/time/olt_time_pkg.sv \
  rtl/time/olt_time_seq.sv rtl/time/olt_pps.sv rtl/time/olt_time_mark.sv rtl/time/olt_time.sv \
  rtl/codemem/olt_code_arbiter.sv rtl/codemem/olt_codemem.sv

# The formal checkers are bound in, and make formal reads this bench's run from the test record
PLATFORM_CHECKERS := rtl/dfe/olt_dfe_pkg.sv dv/formal/olt_unit_sva.sv dv/formal/platform_bind.sv

.PHONY: platform_test platform_test_build

platform_test_build: $(PLATFORM_SIM)

$(PLATFORM_SIM): rtl/common.f rtl/olt_regs.f $(PLATFORM_RTL) $(PLATFORM_CHECKERS) dv/unit/platform/olt_platform_tb.sv
	@mkdir -p $(PLATFORM_BUILD)
	@echo "platform tb: building"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j 2 \
	  --Mdir $(PLATFORM_BUILD) -o olt_platform_tb --top-module olt_platform_tb \
	  -f rtl/olt_regs.f $(filter rtl/time/% rtl/codemem/%,$(PLATFORM_RTL)) $(PLATFORM_CHECKERS) \
	  dv/unit/platform/olt_platform_tb.sv > $(PLATFORM_BUILD)/build.log 2>&1 || \
	  { tail -40 $(PLATFORM_BUILD)/build.log; exit 1; }

platform_test: $(PLATFORM_SIM)
	@echo "platform tb: running, seed $(SEED)"
	@set -o pipefail; $(PLATFORM_SIM) +verilator+seed+$(SEED) | tee $(PLATFORM_BUILD)/run.log
	@grep -q "^PASS" $(PLATFORM_BUILD)/run.log
