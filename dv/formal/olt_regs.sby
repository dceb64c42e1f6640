# Register file proofs

[tasks]
prove

[options]
timeout 600
mode prove

[engines]
abc orpos; pdr

[script]
read_slang -DSYNTHESIS --top olt_regs_fv -I rtl/common rtl/olt_pkg.sv rtl/regs/olt_regs_pkg.sv rtl/regs/olt_regs.sv dv/formal/olt_regs_fv.sv
prep -top olt_regs_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/regs/olt_regs_pkg.sv rtl/regs/olt_regs_pkg.sv
rtl/regs/olt_regs.sv rtl/regs/olt_regs.sv
dv/formal/olt_regs_fv.sv dv/formal/olt_regs_fv.sv
