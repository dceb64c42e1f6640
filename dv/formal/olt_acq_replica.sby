# Acquisition replica FIFO proofs

# Unbounded proof of both properties at code lengths of 256 to 287 chips (MaxCodeLen of the harness)

[tasks]
prove

[options]
timeout 600
mode prove

[engines]
# The second -l turns off the anytime schedule that SymbiYosys adds to pdr. Its time limits are wall clock,
# so on a loaded machine it restarts more often and the proof does more work.
abc orpos; pdr -l

[script]
read_slang -DSYNTHESIS --top olt_acq_replica_fv -I rtl/common rtl/olt_pkg.sv rtl/acq/olt_acq_pkg.sv rtl/acq/olt_acq_replica.sv dv/formal/olt_acq_replica_fv.sv
prep -top olt_acq_replica_fv

[files]
rtl/common/olt_assert.svh rtl/common/olt_assert.svh
rtl/olt_pkg.sv rtl/olt_pkg.sv
rtl/acq/olt_acq_pkg.sv rtl/acq/olt_acq_pkg.sv
rtl/acq/olt_acq_replica.sv rtl/acq/olt_acq_replica.sv
dv/formal/olt_acq_replica_fv.sv dv/formal/olt_acq_replica_fv.sv
