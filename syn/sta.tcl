# Timing at the slow corner before placement

set top    $::env(SYN_TOP)
set out    $::env(SYN_OUT)
set libdir $::env(SYN_LIBDIR)
set period $::env(SYN_PERIOD_PS)

foreach lib [glob $libdir/asap7sc7p5t_*.lib $libdir/fakeram7_*.lib] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
source syn/constraints.sdc

report_checks -path_delay max -group_path_count 20 -format full_clock_expanded -digits 1 > $out/timing_paths.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 > $out/timing_hold.rpt
set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
set fp [open $out/timing_summary.txt w]
puts $fp "period_ps $period"
puts $fp "wns_ps $wns"
puts $fp "tns_ps $tns"
close $fp
puts "sta: period $period ps, worst setup slack $wns ps, total negative slack $tns ps"
