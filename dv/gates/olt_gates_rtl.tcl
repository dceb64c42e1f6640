# olt_top as plain Verilog for Icarus, with the units of GATES_UNITS left as instances of their netlists

yosys -import

set units $::env(GATES_UNITS)
set nets  $::env(GATES_NETS)
set out   $::env(GATES_OUT)

# Read the design as the simulators see it, without the ASAP7 macros and cells
read_slang -DSYNTHESIS --best-effort-hierarchy -f rtl/olt.f --top olt_top
hierarchy -check -top olt_top
yosys proc
opt_clean

# Point every replaced unit at its netlist, known here by its ports only
foreach unit $units {
  read_verilog -lib $nets/$unit/$unit.v
  chtype -set $unit "t:$unit\$*"
  select -assert-min 1 "t:$unit"
}
hierarchy -top olt_top
opt_clean

# Split the bitwise multiplexers, which have no Verilog operator, into bit multiplexers
simplemap t:\$bwmux

write_verilog -noattr $out/olt_top_rtl.v
