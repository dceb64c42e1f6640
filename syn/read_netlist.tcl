# Netlist of make synth in OpenROAD

set top      $::env(SYN_TOP)
set out      $::env(SYN_OUT)
set libdir   $::env(SYN_LIBDIR)
set lefdir   $::env(SYN_LEFDIR)

# Read the technology, the cells and the netlist
read_lef $lefdir/asap7_tech_1x_201209.lef
read_lef $lefdir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [glob $lefdir/fakeram7_*.lef $lefdir/fakeregfile_*.lef] {
  read_lef $lef
}
foreach lib [glob $libdir/asap7sc7p5t_*.lib $libdir/fakeram7_*.lib $libdir/fakeregfile_*.lib] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
