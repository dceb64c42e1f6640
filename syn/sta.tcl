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

report_checks -path_delay max -group_path_count 100 -endpoint_path_count 1 -format full_clock_expanded \
  -fields {net} -digits 1 > $out/timing_paths.rpt
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 -slack_max 0 -format end -digits 1 \
  > $out/timing_endpoints.rpt
# Report the worst path into each register, failing ones first, at most 40
set seen [dict create]
set worst_pins {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 20000 -endpoint_path_count 1] {
  set pin [$path_end pin]
  regsub -all {\[[0-9]+\]} [regsub {_reg(_[0-9]+)?/[A-Z]+$} [get_full_name $pin] ""] "" register
  if {![dict exists $seen $register] && [dict size $seen] < 40} {
    dict set seen $register 1
    lappend worst_pins $pin
  }
}
close [open $out/timing_groups.rpt w]
foreach pin $worst_pins {
  report_checks -to $pin -fields {net} -digits 1 >> $out/timing_groups.rpt
}
report_checks -path_delay min -group_path_count 5 -digits 1 > $out/timing_hold.rpt
set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
set fp [open $out/timing_summary.txt w]
puts $fp "period_ps $period"
puts $fp "wns_ps $wns"
puts $fp "tns_ps $tns"
close $fp
puts "sta: period $period ps, worst setup slack $wns ps, total negative slack $tns ps"
