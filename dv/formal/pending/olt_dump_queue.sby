# Dump queue proofs

[tasks]
prove

[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top olt_dump_queue_fv -I rtl/common rtl/olt_pkg.sv rtl/common/olt_ram_1p.sv rtl/track/olt_track_pkg.sv rtl/track/olt_dump_queue.sv olt_dump_queue_fv.sv
prep -top olt_dump_queue_fv

[files]
rtl/common/olt_assert.svh ../../../rtl/common/olt_assert.svh
rtl/olt_pkg.sv ../../../rtl/olt_pkg.sv
rtl/common/olt_ram_1p.sv ../../../rtl/common/olt_ram_1p.sv
rtl/track/olt_track_pkg.sv ../../../rtl/track/olt_track_pkg.sv
rtl/track/olt_dump_queue.sv ../../../rtl/track/olt_dump_queue.sv
olt_dump_queue_fv.sv olt_dump_queue_fv.sv
