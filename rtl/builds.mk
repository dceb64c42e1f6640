# Shipped builds as top:filelist, linted and elaborated by make lint and make elab

BUILDS ?= \
  olt_ram_1p:rtl/common.f \
  olt_ram_1r1w:rtl/common.f \
  olt_sync_2ff:rtl/common.f \
  olt_rst_sync:rtl/common.f \
  olt_clk_gate:rtl/common.f \
  olt_regs:rtl/olt_regs.f \
  olt_time:rtl/olt_time.f \
  olt_codemem:rtl/olt_codemem.f \
  olt_dma:rtl/olt_dma.f \
  olt_dfe:rtl/olt_dfe.f \
  olt_loop:rtl/olt_loop.f \
  olt_acq:rtl/olt_acq.f \
  olt_ctx:rtl/olt_ctx.f \
  olt_top:rtl/olt.f

# Yosys reads the whole design once; the units are part of it
ELAB_TOPS ?= olt_top:rtl/olt.f
