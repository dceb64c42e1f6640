# APB code SRAM window stall proofs

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top olt_apb_code_fv -I rtl/common rtl/olt_pkg.sv rtl/regs/olt_regs_pkg.sv rtl/regs/olt_regs.sv dv/formal/olt_ram_1p_timing_fv.sv rtl/codemem/olt_code_arbiter.sv rtl/codemem/olt_codemem.sv dv/formal/olt_apb_code_fv.sv
prep -top olt_apb_code_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/regs/olt_regs_pkg.sv rtl/regs/olt_regs_pkg.sv
rtl/regs/olt_regs.sv rtl/regs/olt_regs.sv
rtl/codemem/olt_code_arbiter.sv rtl/codemem/olt_code_arbiter.sv
rtl/codemem/olt_codemem.sv rtl/codemem/olt_codemem.sv
dv/formal/olt_ram_1p_timing_fv.sv dv/formal/olt_ram_1p_timing_fv.sv
dv/formal/olt_apb_code_fv.sv dv/formal/olt_apb_code_fv.sv
