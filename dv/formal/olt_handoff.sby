# Hand-off against APB ownership proofs

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc orpos; pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top olt_handoff_fv -I rtl/common rtl/olt_pkg.sv rtl/track/olt_track_pkg.sv rtl/track/olt_ctx_csr.sv rtl/track/olt_handoff.sv rtl/track/olt_ctx_flags.sv dv/formal/olt_handoff_slice.sv dv/formal/olt_handoff_ref.sv dv/formal/olt_handoff_fv.sv
prep -top olt_handoff_fv
# The vector word write shifts in undefined bits that it never keeps
techmap t:$shiftx
setundef -anyseq

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/track/olt_track_pkg.sv rtl/track/olt_track_pkg.sv
rtl/track/olt_ctx_csr.sv rtl/track/olt_ctx_csr.sv
rtl/track/olt_handoff.sv rtl/track/olt_handoff.sv
rtl/track/olt_ctx_flags.sv rtl/track/olt_ctx_flags.sv
dv/formal/olt_handoff_slice.sv dv/formal/olt_handoff_slice.sv
dv/formal/olt_handoff_ref.sv dv/formal/olt_handoff_ref.sv
dv/formal/olt_handoff_fv.sv dv/formal/olt_handoff_fv.sv
