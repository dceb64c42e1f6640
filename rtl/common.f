+incdir+rtl/common
rtl/olt_pkg.sv
rtl/common/olt_ram_1p.sv
rtl/common/olt_ram_1r1w.sv
rtl/common/olt_clk_gate.sv
rtl/common/olt_sync_2ff.sv
rtl/common/olt_rst_sync.sv
