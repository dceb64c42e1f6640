`verilator_config

// Package constants are shared with software and the testbench, not all are used in RTL
lint_off -rule UNUSEDPARAM -file "*olt_pkg.sv"

// The lane pipeline alone uses these track constants, so a build of the shared logic leaves them unused
lint_off -rule UNUSEDPARAM -file "*rtl/track/olt_track_pkg.sv" -match "*'RewindChips'*"
lint_off -rule UNUSEDPARAM -file "*rtl/track/olt_track_pkg.sv" -match "*'TapIntWidth'*"
// The loop stage numbers cover the whole pipeline, and each partition of the loop engine linted
// as a top uses its own
lint_off -rule UNUSEDPARAM -file "*rtl/loop/olt_loop_pkg.sv"
// Each layout partition of the acquisition engine uses part of its package, and the types sized
// by the cell count sit in a class of that package
lint_off -rule UNUSEDPARAM -file "*rtl/acq/olt_acq_pkg.sv"
lint_off -rule DECLFILENAME -file "*rtl/acq/olt_acq_pkg.sv" -match "*CLASS name: 'olt_acq_types'*"

// Assertions sample the reset in disable iff, which is not a second flop reset
lint_off -rule SYNCASYNCNET

// The loop engine's only register is read-only, so write data is never used
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_loop_engine.sv" -match "*'csr_req_i'*"

// Loop configuration words are read in part: the RAM output gives CODE_MS and CN0_WINDOW only,
// the lock detectors take the thresholds and the filter the gains
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_loop_engine.sv" -match "*'cfg_rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_lock_cn0.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_loop_filter.sv" -match "*'cfg_i'*"

// The filter takes the modes and rates of the dump, and its activity test reads two context fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_loop_filter.sv" -match "*'dump_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_loop_filter.sv" -match "*'stage'*"

// The C/N0 ratio uses the CORDIC quotient only
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_lock_cn0.sv" -match "*'cordic_rsp_i'*"

// Rounding and scaling drop bits by design: the angle keeps bits 17:2 of the rounded z, FD and CD
// keep 16 bits, a square of two 16-bit values fits 33 bits, the logarithm takes a 6-bit mantissa
// and a gain term fits 32 bits for every field value
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_cordic.sv" -match "*'z_round'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_loop_disc.sv" -match "*'rounded'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_loop_disc.sv" -match "*'quotient'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_lock_cn0.sv" -match "*'product'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_lock_cn0.sv" -match "*'fraction'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/olt_loop_pkg.sv" -match "*'shifted'*"

// Macro selects the macro mapping, which only the synthesis build compiles
lint_off -rule UNUSEDPARAM -file "*rtl/common/olt_ram_*.sv" -match "*'Macro'*"

// Lane and channel numbers keep the package widths at every lane count, so at a reduced lane count they
// index shorter vectors. The register decode and the hand-off pool stop at the last channel.
lint_off -rule WIDTHTRUNC -file "*rtl/track/olt_ctx_*.sv" -match "Bit extraction of var*requires*bit index*"
lint_off -rule WIDTHTRUNC -file "*rtl/track/olt_fetch.sv" -match "Bit extraction of var*requires*bit index*"
lint_off -rule WIDTHTRUNC -file "*rtl/track/olt_dump_queue.sv" -match "Bit extraction of var*requires*bit index*"
