# Synthesis to ASAP7 standard cells

yosys -import

set top      $::env(SYN_TOP)
set filelist $::env(SYN_FILELIST)
set out      $::env(SYN_OUT)
set libdir   $::env(SYN_LIBDIR)
set period   $::env(SYN_PERIOD_PS)
set maxbits  $::env(SYN_MEMORY_MAX_BITS)

# Top-level parameters as name=value, and extra defines
set paramargs {}
if {[info exists ::env(SYN_PARAMS)]} {
  foreach setting $::env(SYN_PARAMS) {
    lappend paramargs -G $setting
  }
}
if {[info exists ::env(SYN_DEFINES)]} {
  foreach define $::env(SYN_DEFINES) {
    lappend paramargs -D$define
  }
}

# Cell libraries of the slow corner
set seqlib [glob $libdir/asap7sc7p5t_SEQ_*.lib]
set statargs {}
foreach lib [glob $libdir/asap7sc7p5t_*.lib] {
  lappend statargs -liberty $lib
}
set gateargs {}
foreach lib [glob $libdir/asap7sc7p5t_SIMPLE_*.lib $libdir/asap7sc7p5t_INVBUF_*.lib \
               $libdir/asap7sc7p5t_AO_*.lib $libdir/asap7sc7p5t_OA_*.lib] {
  lappend gateargs -liberty $lib
}
foreach cell $::env(SYN_DONT_USE) {
  lappend gateargs -dont_use $cell
}

# Read the cells and the macros as black boxes
foreach lib [glob $libdir/*.lib] {
  read_liberty -lib $lib
}

# Read the design with the RAM wrappers on macros and the clock gates on cells
read_slang -DSYNTHESIS -DOLT_ASAP7_MACROS -DOLT_ASAP7_CELLS --best-effort-hierarchy \
  -f $filelist rtl/common/olt_ram_1p_macro.sv rtl/common/olt_ram_1r1w_macro.sv --top $top {*}$paramargs
hierarchy -check -top $top
yosys proc
opt_clean
memory_collect

# List every array that stays in flops, and refuse one over the limit outside the lane contexts
set arrays [open $out/flop_arrays.txt w]
set refused {}
tee -q -o $out/memories.il dump -m t:\$mem_v2
set module ""
set cell ""
set fh [open $out/memories.il r]
while {[gets $fh line] >= 0} {
  if {[regexp {^module \\?(\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^\s*cell \$mem_v2 \\?(\S+)} $line -> name]} {
    set cell $name
  } elseif {[regexp {^\s*parameter \\(WIDTH|SIZE) (\d+)} $line -> key value]} {
    set param($key) $value
  } elseif {$cell ne "" && [regexp {^\s*end\s*$} $line]} {
    set shape "$param(SIZE)x$param(WIDTH)"
    set bits [expr {$param(SIZE) * $param(WIDTH)}]
    puts $arrays "$module $cell $shape $bits"
    if {$bits > $maxbits && ![regexp $::env(SYN_FLOP_ARRAYS) $module]} {
      lappend refused "$module $cell $shape"
    }
    set cell ""
  }
}
close $fh
close $arrays
file delete $out/memories.il
if {[llength $refused] > 0} {
  error "arrays over $maxbits bits left in flops: [join $refused {, }]"
}

# Keep the unit boundaries and flatten everything inside a unit, so that the mapper sees
# whole paths across submodules. The reader names every instance's module after its path.
set modules [tee -q -s result.string select -list-mod *]
foreach unit $::env(SYN_KEEP) {
  if {[lsearch -glob $modules "$unit\$*"] >= 0} {
    setattr -mod -set keep_hierarchy 1 "$unit\$*"
  }
}
flatten

# Build adders as Sklansky prefix trees rather than ripple chains
synth -top $top -noabc -extra-map +/choices/sklansky.v

# Name flops after the registers they hold so that timing paths are readable
yosys rename -wire -suffix _reg t:*DFF*
dfflibmap -liberty $seqlib
opt -purge

# Map with the delay target onto the combinational libraries
setundef -zero
abc -D $period {*}$gateargs
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped

# Write the reports and the netlist with the unit hierarchy
tee -q -o $out/cells.txt stat {*}$statargs
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
