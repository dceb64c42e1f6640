# DMA unit testbench

DMA_BUILD := $(BUILD)/dma
DMA_TESTS := regs basic ready_after_valid coalesce meas_timing error reset stress large_ring room_edge
DMA_SIM := $(DMA_BUILD)/obj/Volt_dma_tb

# The formal checkers are bound in, and make formal reads this bench's runs from the test record
DMA_CHECKERS := dv/formal/dma_bind.sv dv/formal/dma_record_bind.sv

.PHONY: test-dma test-dma_build

test-dma_build: $(DMA_SIM)

$(DMA_SIM): rtl/olt_dma.f $(wildcard rtl/dma/*.sv) $(DMA_CHECKERS) dv/unit/dma/olt_dma_tb.sv dv/unit/dma/olt_dma_tb.cpp
	@mkdir -p $(DMA_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert -Wno-fatal -O2 -CFLAGS -O1 \
	  --x-assign unique --x-initial unique -Mdir $(DMA_BUILD)/obj \
	  -f rtl/olt_dma.f $(DMA_CHECKERS) dv/unit/dma/olt_dma_tb.sv dv/unit/dma/olt_dma_tb.cpp \
	  --top-module olt_dma_tb > $(DMA_BUILD)/build.log

test-dma: $(DMA_SIM)
	@set -e; for t in $(DMA_TESTS); do \
	  echo "test-dma: $$t seed $(SEED)"; \
	  $(DMA_SIM) --test $$t --seed $(SEED); \
	done
