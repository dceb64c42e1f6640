`verilator_config

// Package constants are shared with software and the testbench, not all are used in RTL
lint_off -rule UNUSEDPARAM -file "*olt_pkg.sv"

// Assertions sample the reset in disable iff, which is not a second flop reset
lint_off -rule SYNCASYNCNET

// Loop pipeline contexts carry each field only through the stages that use it, and struct ports are read in part
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/*.sv"

// Macro selects the macro mapping, which only the synthesis build compiles
lint_off -rule UNUSEDPARAM -file "*rtl/common/olt_ram_*.sv" -match "*'Macro'*"

// Lane and channel numbers keep the package widths at every lane count, so at a reduced lane count they
// index shorter vectors. The register decode and the hand-off pool stop at the last channel.
lint_off -rule WIDTHTRUNC -file "*rtl/track/olt_ctx_*.sv" -match "Bit extraction of var*requires*bit index*"
lint_off -rule WIDTHTRUNC -file "*rtl/track/olt_fetch.sv" -match "Bit extraction of var*requires*bit index*"
lint_off -rule WIDTHTRUNC -file "*rtl/track/olt_dump_queue.sv" -match "Bit extraction of var*requires*bit index*"
