# Synthesis to ASAP7 standard cells

yosys -import

set top      $::env(SYN_TOP)
set filelist $::env(SYN_FILELIST)
set out      $::env(SYN_OUT)
set libdir   $::env(SYN_LIBDIR)
set period   $::env(SYN_PERIOD_PS)

# Cell libraries of the slow corner
set libargs {}
foreach lib [glob $libdir/asap7sc7p5t_*.lib] {
  lappend libargs -liberty $lib
}
set seqargs [list -liberty [glob $libdir/asap7sc7p5t_SEQ_*.lib]]

# Give ABC the simple gates only, because it crashes on the AO, OA and SEQ libraries
set gateargs {}
foreach lib [glob $libdir/asap7sc7p5t_SIMPLE_*.lib $libdir/asap7sc7p5t_INVBUF_*.lib] {
  lappend gateargs -liberty $lib
}

# Read the fakeram macros as black boxes
foreach lib [glob $libdir/fakeram7_*.lib] {
  read_liberty -lib $lib
}

# Read the design with the RAM wrappers mapped to macros
read_slang -DSYNTHESIS -DOLT_ASAP7_MACROS --best-effort-hierarchy -f $filelist rtl/common/olt_ram_1p_macro.sv --top $top
hierarchy -check -top $top

# Keep the unit boundaries and flatten everything inside a unit, so that the mapper can buffer
# nets that fan out across submodules, such as a RAM wrapper's read address
foreach unit $::env(SYN_KEEP) {
  setattr -mod -set keep_hierarchy 1 $unit
}
yosys proc
flatten

# Map to cells, keeping the unit hierarchy for the cell count
synth -top $top
# Name flops after the registers they hold so that timing paths are readable
yosys rename -wire -suffix _reg t:*DFF*
dfflibmap {*}$seqargs
# Map with the classic mapper, because this ABC build crashes in &nf
set script "+strash;ifraig;scorr;dc2;dretime;strash;dch,-f;map,-D,$period;topo;buffer,-N,8;upsize,-D,$period;dnsize,-D,$period"
abc -script $script {*}$gateargs
opt_clean
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -o $out/cells.txt stat {*}$libargs

# Write a flat netlist for timing
yosys proc
flatten
opt_clean -purge
tee -o $out/cells_flat.txt stat {*}$libargs
write_verilog -noattr -noexpr $out/$top.v
