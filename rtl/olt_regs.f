-f rtl/common.f
rtl/regs/olt_regs_pkg.sv
rtl/regs/olt_regs.sv
