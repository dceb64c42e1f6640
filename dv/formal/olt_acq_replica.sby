# Acquisition replica FIFO proofs

# Both tasks are unbounded proofs at code lengths of 256 to 287 chips (MaxCodeLen of the harness)

[tasks]
keep
primed

[options]
timeout 600
mode prove

[engines]
# The second -l turns off the anytime schedule that SymbiYosys adds to pdr. Its time limits are wall clock,
# so on a loaded machine it restarts more often and the proof takes longer.
keep: abc pdr -l
primed: abc pdr

[script]
keep: read_slang -DSYNTHESIS --top olt_acq_replica_fv -I rtl/common rtl/olt_pkg.sv rtl/acq/olt_acq_pkg.sv rtl/acq/olt_acq_replica.sv dv/formal/olt_acq_replica_fv.sv
primed: read_slang -DSYNTHESIS -DOLT_FV_PRIMED --top olt_acq_replica_fv -I rtl/common rtl/olt_pkg.sv rtl/acq/olt_acq_pkg.sv rtl/acq/olt_acq_replica.sv dv/formal/olt_acq_replica_fv.sv
prep -top olt_acq_replica_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/acq/olt_acq_pkg.sv rtl/acq/olt_acq_pkg.sv
rtl/acq/olt_acq_replica.sv rtl/acq/olt_acq_replica.sv
dv/formal/olt_acq_replica_fv.sv dv/formal/olt_acq_replica_fv.sv
