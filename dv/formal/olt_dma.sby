# DMA record path proofs

[tasks]
order
split
cover

[options]
timeout 600
order: mode prove
split: mode prove
split: depth 6
cover: mode cover
cover: depth 40

[engines]
order: abc orpos; pdr
split: smtbmc bitwuzla
cover: smtbmc yices

[script]
order: read_slang -DSYNTHESIS --top olt_dma_fv -I rtl/common rtl/olt_pkg.sv dv/formal/olt_clk_gate_fv.sv rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_regs.sv rtl/dma/olt_dma_ring.sv dv/formal/olt_dma_staging_fv.sv rtl/dma/olt_dma_rows.sv rtl/dma/olt_dma_meas.sv rtl/dma/olt_dma_axi.sv rtl/dma/olt_dma.sv dv/formal/olt_dma_fv.sv
split: read_slang -DSYNTHESIS -DOLT_FV_SPLIT --top olt_dma_fv -I rtl/common rtl/olt_pkg.sv dv/formal/olt_clk_gate_fv.sv rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_regs.sv rtl/dma/olt_dma_ring.sv dv/formal/olt_dma_staging_fv.sv rtl/dma/olt_dma_rows.sv rtl/dma/olt_dma_meas.sv rtl/dma/olt_dma_axi.sv rtl/dma/olt_dma.sv dv/formal/olt_dma_fv.sv
cover: read_slang -DSYNTHESIS -DOLT_FV_COVER --top olt_dma_fv -I rtl/common rtl/olt_pkg.sv dv/formal/olt_clk_gate_fv.sv rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_regs.sv rtl/dma/olt_dma_ring.sv dv/formal/olt_dma_staging_fv.sv rtl/dma/olt_dma_rows.sv rtl/dma/olt_dma_meas.sv rtl/dma/olt_dma_axi.sv rtl/dma/olt_dma.sv dv/formal/olt_dma_fv.sv
prep -top olt_dma_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_pkg.sv
rtl/dma/olt_dma_regs.sv rtl/dma/olt_dma_regs.sv
rtl/dma/olt_dma_ring.sv rtl/dma/olt_dma_ring.sv
rtl/dma/olt_dma_rows.sv rtl/dma/olt_dma_rows.sv
rtl/dma/olt_dma_meas.sv rtl/dma/olt_dma_meas.sv
rtl/dma/olt_dma_axi.sv rtl/dma/olt_dma_axi.sv
rtl/dma/olt_dma.sv rtl/dma/olt_dma.sv
dv/formal/olt_dma_staging_fv.sv dv/formal/olt_dma_staging_fv.sv
dv/formal/olt_dma_fv.sv dv/formal/olt_dma_fv.sv
dv/formal/olt_clk_gate_fv.sv dv/formal/olt_clk_gate_fv.sv
