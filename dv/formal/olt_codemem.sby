# Code SRAM port proofs

[tasks]
order
data

[options]
timeout 600
order: mode prove
data: mode bmc
data: depth 24

[engines]
order: abc orpos; pdr
data: abc bmc3

[script]
order: read_slang -DSYNTHESIS --top olt_codemem_fv -I rtl/common rtl/olt_pkg.sv dv/formal/olt_ram_1p_fv.sv rtl/codemem/olt_code_arbiter.sv rtl/codemem/olt_codemem.sv dv/formal/olt_codemem_fv.sv
data: read_slang -DSYNTHESIS -DOLT_FV_DATA --top olt_codemem_fv -I rtl/common rtl/olt_pkg.sv dv/formal/olt_ram_1p_fv.sv rtl/codemem/olt_code_arbiter.sv rtl/codemem/olt_codemem.sv dv/formal/olt_codemem_fv.sv
prep -top olt_codemem_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/codemem/olt_code_arbiter.sv rtl/codemem/olt_code_arbiter.sv
rtl/codemem/olt_codemem.sv rtl/codemem/olt_codemem.sv
dv/formal/olt_ram_1p_fv.sv dv/formal/olt_ram_1p_fv.sv
dv/formal/olt_codemem_fv.sv dv/formal/olt_codemem_fv.sv
