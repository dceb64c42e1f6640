# Code SRAM arbiter proofs

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 32

[engines]
prove: abc orpos; pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top olt_code_arbiter_fv -I rtl/common rtl/olt_pkg.sv rtl/codemem/olt_code_arbiter.sv dv/formal/olt_code_arbiter_fv.sv
prep -top olt_code_arbiter_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/codemem/olt_code_arbiter.sv rtl/codemem/olt_code_arbiter.sv
dv/formal/olt_code_arbiter_fv.sv dv/formal/olt_code_arbiter_fv.sv
