+incdir+rtl/common
rtl/olt_pkg.sv
rtl/common/olt_ram_1p.sv
rtl/common/olt_ram_1r1w.sv
rtl/common/olt_sync_2ff.sv
rtl/common/olt_rst_sync.sv
rtl/common/olt_clk_gate.sv
rtl/loop/olt_loop_pkg.sv
rtl/loop/olt_loop_table_pkg.sv
rtl/loop/olt_cordic.sv
rtl/loop/olt_loop_mult.sv
rtl/loop/olt_loop_disc.sv
rtl/loop/olt_lock_cn0.sv
rtl/loop/olt_loop_filter.sv
rtl/loop/olt_loop_engine.sv
rtl/loop/olt_loop.sv
