# DMA ring index proofs

[tasks]
prove
meas
cover

[options]
timeout 600
prove: mode prove
meas: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc orpos; pdr
meas: abc orpos; pdr
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS --top olt_dma_ring_fv -I rtl/common rtl/olt_pkg.sv rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_ring.sv dv/formal/olt_dma_ring_fv.sv
meas: read_slang -DSYNTHESIS -DOLT_FV_MEAS_RING --top olt_dma_ring_fv -I rtl/common rtl/olt_pkg.sv rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_ring.sv dv/formal/olt_dma_ring_fv.sv
cover: read_slang -DSYNTHESIS --top olt_dma_ring_fv -I rtl/common rtl/olt_pkg.sv rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_ring.sv dv/formal/olt_dma_ring_fv.sv
prep -top olt_dma_ring_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_pkg.sv
rtl/dma/olt_dma_ring.sv rtl/dma/olt_dma_ring.sv
dv/formal/olt_dma_ring_fv.sv dv/formal/olt_dma_ring_fv.sv
