+incdir+rtl/common
rtl/olt_pkg.sv
rtl/common/olt_ram_1p.sv
rtl/common/olt_ram_1r1w.sv
rtl/common/olt_clk_gate.sv
rtl/common/olt_sync_2ff.sv
rtl/common/olt_rst_sync.sv
rtl/dfe/olt_dfe_pkg.sv
rtl/dfe/olt_dfe_sine.sv
rtl/dfe/olt_dfe_dc.sv
rtl/dfe/olt_dfe_blanker.sv
rtl/dfe/olt_dfe_notch.sv
rtl/dfe/olt_dfe_requant.sv
rtl/dfe/olt_dfe_hist.sv
rtl/dfe/olt_dfe_regs.sv
rtl/dfe/olt_dfe.sv
