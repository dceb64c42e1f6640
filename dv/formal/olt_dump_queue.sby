# Dump queue proofs

[tasks]
bmc
small
cover

[options]
timeout 600
bmc: mode bmc
bmc: depth 12
small: mode bmc
small: depth 11
cover: mode cover
cover: depth 11

[engines]
bmc: abc bmc3
small: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS --top olt_dump_queue_fv -I rtl/common rtl/olt_pkg.sv dv/formal/olt_ram_1p_dump_fv.sv rtl/track/olt_track_pkg.sv rtl/track/olt_dump_queue.sv dv/formal/olt_dump_queue_fv.sv
small: read_slang -DSYNTHESIS -DDQ_SMALL --top olt_dump_queue_fv -I rtl/common rtl/olt_pkg.sv dv/formal/olt_ram_1p_dump_fv.sv rtl/track/olt_track_pkg.sv rtl/track/olt_dump_queue.sv dv/formal/olt_dump_queue_fv.sv
cover: read_slang -DSYNTHESIS -DDQ_SMALL --top olt_dump_queue_fv -I rtl/common rtl/olt_pkg.sv dv/formal/olt_ram_1p_dump_fv.sv rtl/track/olt_track_pkg.sv rtl/track/olt_dump_queue.sv dv/formal/olt_dump_queue_fv.sv
prep -top olt_dump_queue_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/track/olt_track_pkg.sv rtl/track/olt_track_pkg.sv
rtl/track/olt_dump_queue.sv rtl/track/olt_dump_queue.sv
dv/formal/olt_ram_1p_dump_fv.sv dv/formal/olt_ram_1p_dump_fv.sv
dv/formal/olt_dump_queue_fv.sv dv/formal/olt_dump_queue_fv.sv
