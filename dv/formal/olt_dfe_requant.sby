# Requantizer proofs

[tasks]
prove

[options]
timeout 600
mode prove

[engines]
abc orpos; pdr

[script]
read_slang -DSYNTHESIS --top olt_dfe_requant_fv -I rtl/common rtl/olt_pkg.sv rtl/dfe/olt_dfe_pkg.sv rtl/dfe/olt_dfe_requant.sv dv/formal/olt_dfe_requant_fv.sv
prep -top olt_dfe_requant_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/dfe/olt_dfe_pkg.sv rtl/dfe/olt_dfe_pkg.sv
rtl/dfe/olt_dfe_requant.sv rtl/dfe/olt_dfe_requant.sv
dv/formal/olt_dfe_requant_fv.sv dv/formal/olt_dfe_requant_fv.sv
