+incdir+rtl/common
rtl/olt_pkg.sv
rtl/common/olt_ram_1p.sv
rtl/common/olt_ram_1r1w.sv
rtl/common/olt_sync_2ff.sv
rtl/common/olt_rst_sync.sv
rtl/common/olt_clk_gate.sv
rtl/dma/olt_dma_pkg.sv
rtl/dma/olt_dma_rows.sv
rtl/dma/olt_dma_regs.sv
rtl/dma/olt_dma_ring.sv
rtl/dma/olt_dma_staging.sv
rtl/dma/olt_dma_meas.sv
rtl/dma/olt_dma_axi.sv
rtl/dma/olt_dma.sv
