# Time base sample count proofs

[tasks]
prove

[options]
timeout 600
mode prove
depth 5

[engines]
# k-induction of depth 5, because pdr had not built the invariant of the 64-bit carries after 600 s
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top olt_time_fv -I rtl/common rtl/olt_pkg.sv rtl/common/olt_rst_sync.sv rtl/common/olt_sync_2ff.sv rtl/time/olt_time_pkg.sv rtl/time/olt_time_seq.sv rtl/time/olt_pps.sv rtl/time/olt_time_mark.sv rtl/time/olt_time.sv dv/formal/olt_time_fv.sv
prep -top olt_time_fv
# The quarter select of the next count becomes a shift whose positions past the count are undefined.
# No slot selects them, and leaving them free keeps the proof sound.
techmap t:$shiftx
setundef -anyseq

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/common/olt_rst_sync.sv rtl/common/olt_rst_sync.sv
rtl/common/olt_sync_2ff.sv rtl/common/olt_sync_2ff.sv
rtl/time/olt_time_pkg.sv rtl/time/olt_time_pkg.sv
rtl/time/olt_time_seq.sv rtl/time/olt_time_seq.sv
rtl/time/olt_pps.sv rtl/time/olt_pps.sv
rtl/time/olt_time_mark.sv rtl/time/olt_time_mark.sv
rtl/time/olt_time.sv rtl/time/olt_time.sv
dv/formal/olt_time_fv.sv dv/formal/olt_time_fv.sv
