# Code SRAM arbiter proofs

[tasks]
prove
apb
cover

[options]
timeout 600
prove: mode prove
apb: mode prove
cover: mode cover
cover: depth 48

[engines]
prove: abc pdr
apb: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL --top olt_code_arbiter_fv -I rtl/common rtl/olt_pkg.sv rtl/codemem/olt_code_arbiter.sv dv/formal/olt_code_arbiter_fv.sv
apb: read_slang -DSYNTHESIS -DFORMAL -DOLT_FV_APB --top olt_code_arbiter_fv -I rtl/common rtl/olt_pkg.sv rtl/codemem/olt_code_arbiter.sv dv/formal/olt_code_arbiter_fv.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DOLT_FV_APB --top olt_code_arbiter_fv -I rtl/common rtl/olt_pkg.sv rtl/codemem/olt_code_arbiter.sv dv/formal/olt_code_arbiter_fv.sv
prep -top olt_code_arbiter_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/codemem/olt_code_arbiter.sv rtl/codemem/olt_code_arbiter.sv
dv/formal/olt_code_arbiter_fv.sv dv/formal/olt_code_arbiter_fv.sv
