# Acquisition unit testbench: acq_test, acq_peak_test, acq_speed, acq_trials

ACQ_BUILD := $(BUILD)/acq
ACQ_BENCH := $(ACQ_BUILD)/obj/Vtb_acq
ACQ_RTL := $(shell grep -v '^+' rtl/olt_acq.f)
ACQ_TB := dv/unit/acq/tb_acq.sv dv/unit/acq/tb_acq.cpp

.PHONY: acq_bench acq_test acq_speed acq_trials

acq_bench: $(ACQ_BENCH)

# acq_test and acq_peak_test can start together on two test workers, so the build holds a lock and
# the second one builds only what the first left out of date
$(ACQ_BENCH): rtl/olt_acq.f $(ACQ_RTL) $(ACQ_TB)
	@mkdir -p $(ACQ_BUILD)
	flock $(ACQ_BUILD)/.build.lock sh -c '[ -x $@ ] && [ -z "$$(find $^ -newer $@)" ] || \
	  $(VERILATOR) --cc --exe --build -j 2 -O2 --assert -Wno-fatal -Wno-lint \
	  -CFLAGS "-O2 -std=c++17" -Mdir $(ACQ_BUILD)/obj -f rtl/olt_acq.f \
	  $(ACQ_TB) --top-module tb_acq -o Vtb_acq'

# The mutant runner sets ACQ_ARGS=--stop-on-error
ACQ_ARGS ?=

acq_test: $(ACQ_BENCH)
	python3 dv/unit/acq/acq_run.py test --bench $(ACQ_BENCH) --workdir $(ACQ_BUILD)/test $(ACQ_ARGS)

# The single-capture tests on the 64-cell array of the layout, outside CI. The search takes 16 times
# as many passes, so the cycle limits grow alike and the 4 ms search time does not apply.
ACQ_SMALL_BUILD := $(BUILD)/acq_cells64
ACQ_SMALL_BENCH := $(ACQ_SMALL_BUILD)/obj/Vtb_acq
ACQ_SMALL_TESTS ?= refused code_511 soft_reset boc far_bins frame_12 start_stopped busy_writes

$(ACQ_SMALL_BENCH): rtl/olt_acq.f $(ACQ_RTL) $(ACQ_TB)
	@mkdir -p $(ACQ_SMALL_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 -O2 --assert -Wno-fatal -Wno-lint \
	  -CFLAGS "-O2 -std=c++17" -Mdir $(ACQ_SMALL_BUILD)/obj -f rtl/olt_acq.f -GCells=64 \
	  $(ACQ_TB) --top-module tb_acq -o Vtb_acq

.PHONY: acq_test_cells64
acq_test_cells64: $(ACQ_SMALL_BENCH)
	python3 dv/unit/acq/acq_run.py test --cells 64 --only "$(ACQ_SMALL_TESTS)" --bench $(ACQ_SMALL_BENCH) \
	  --workdir $(ACQ_SMALL_BUILD)/test

# Peak ties and soft resets inside the drains, on both cell counts
.PHONY: acq_peak_test acq_peak_test_cells64
acq_peak_test: $(ACQ_BENCH)
	python3 dv/unit/acq/acq_run.py peak --bench $(ACQ_BENCH) --workdir $(ACQ_BUILD)/peak $(ACQ_ARGS)

acq_peak_test_cells64: $(ACQ_SMALL_BENCH)
	python3 dv/unit/acq/acq_run.py peak --cells 64 --bench $(ACQ_SMALL_BENCH) --workdir $(ACQ_SMALL_BUILD)/peak

acq_speed: $(ACQ_BENCH)
	python3 dv/unit/acq/acq_run.py speed --bench $(ACQ_BENCH) --workdir $(ACQ_BUILD)/speed

acq_trials: $(ACQ_BENCH)
	python3 dv/unit/acq/acq_run.py trials --bench $(ACQ_BENCH) --workdir $(ACQ_BUILD)/trials

.PHONY: acq_test_build
acq_test_build: $(ACQ_BENCH)
