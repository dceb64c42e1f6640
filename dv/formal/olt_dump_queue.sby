# Dump queue proofs

[tasks]
bmc

[options]
timeout 600
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS --top olt_dump_queue_fv -I rtl/common rtl/olt_pkg.sv dv/formal/olt_ram_1p_dump_fv.sv rtl/track/olt_track_pkg.sv rtl/track/olt_dump_queue.sv dv/formal/olt_dump_queue_fv.sv
prep -top olt_dump_queue_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/track/olt_track_pkg.sv rtl/track/olt_track_pkg.sv
rtl/track/olt_dump_queue.sv rtl/track/olt_dump_queue.sv
dv/formal/olt_ram_1p_dump_fv.sv dv/formal/olt_ram_1p_dump_fv.sv
dv/formal/olt_dump_queue_fv.sv dv/formal/olt_dump_queue_fv.sv
