# Register file, time base and code SRAM testbench

.PHONY: platform_test platform_test_build

platform_test:
	@bash dv/unit/platform/run.sh

platform_test_build:
	@PLATFORM_BUILD_ONLY=1 bash dv/unit/platform/run.sh
