# DMA AXI write manager proofs

[tasks]
write
response
addr

[options]
timeout 600
mode prove
addr: depth 4

[engines]
write: abc orpos; pdr
response: abc orpos; pdr
addr: smtbmc bitwuzla

[script]
write: read_slang -DSYNTHESIS -DOLT_FV_WRITE --top olt_dma_axi_fv -I rtl/common rtl/olt_pkg.sv rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_axi.sv dv/formal/olt_dma_axi_fv.sv
response: read_slang -DSYNTHESIS --top olt_dma_axi_fv -I rtl/common rtl/olt_pkg.sv rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_axi.sv dv/formal/olt_dma_axi_fv.sv
addr: read_slang -DSYNTHESIS -DOLT_FV_ADDR --top olt_dma_axi_fv -I rtl/common rtl/olt_pkg.sv rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_axi.sv dv/formal/olt_dma_axi_fv.sv
prep -top olt_dma_axi_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/dma/olt_dma_pkg.sv rtl/dma/olt_dma_pkg.sv
rtl/dma/olt_dma_axi.sv rtl/dma/olt_dma_axi.sv
dv/formal/olt_dma_axi_fv.sv dv/formal/olt_dma_axi_fv.sv
