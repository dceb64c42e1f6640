# Timing at the slow corner after fan-out buffering

set period $::env(SYN_PERIOD_PS)

# Read the netlist and the constraints
source syn/read_netlist.tcl
source syn/constraints.sdc
puts "sta: [llength [get_cells -hierarchical *]] cells linked"

# Buffer every net over the platform's limits, as placement would
set_max_fanout $::env(SYN_MAX_FANOUT) [current_design]
set_max_transition $::env(SYN_MAX_TRANSITION_PS) [current_design]
set_dont_use $::env(SYN_DONT_USE)
set cells_before [llength [get_cells -hierarchical *]]
repair_design -pre_placement
set buffers [expr {[llength [get_cells -hierarchical *]] - $cells_before}]
puts "sta: repair_design added $buffers buffers"
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/design_rules.rpt

# Report the worst paths
report_checks -path_delay max -group_path_count 100 -endpoint_path_count 1 -format full_clock_expanded \
  -fields {net fanout} -digits 1 > $out/timing_paths.rpt
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 -slack_max 0 -format end \
  -digits 1 > $out/timing_endpoints.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 > $out/timing_hold.rpt

# Sort every timed endpoint into the kept module instance that holds it
set units [dict create]
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack eq "" || $slack > 1e29} {
    continue
  }
  set path [lrange [split [get_full_name $pin] /] 0 end-2]
  set unit [expr {[llength $path] > 0 ? [join $path /] : $top}]
  if {![dict exists $units $unit]} {
    dict set units $unit [list 0 0 0.0 1e30 ""]
  }
  lassign [dict get $units $unit] count failing tns wns worst
  incr count
  if {$slack < 0} {
    incr failing
    set tns [expr {$tns + $slack}]
  }
  if {$slack < $wns} {
    set wns $slack
    set worst $pin
  }
  dict set units $unit [list $count $failing $tns $wns $worst]
}
set fp [open $out/timing_units.txt w]
close [open $out/timing_groups.rpt w]
set sorted_wns 1e30
dict for {unit data} $units {
  lassign $data count failing tns wns worst
  puts $fp [format "%s %d %d %.1f %.1f" $unit $count $failing $tns $wns]
  report_checks -to $worst -fields {net fanout} -digits 1 >> $out/timing_groups.rpt
  set sorted_wns [expr {min($sorted_wns, $wns)}]
}
close $fp

# Check that every failing endpoint was sorted into a unit
set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
if {$wns < 0 && $sorted_wns > $wns + 0.05} {
  puts "sta: worst slack $wns ps is on an endpoint that no unit holds"
  exit 1
}
set fp [open $out/timing_summary.txt w]
puts $fp "period_ps $period"
puts $fp "wns_ps $wns"
puts $fp "tns_ps $tns"
puts $fp "buffers $buffers"
close $fp
puts "sta: period $period ps, worst setup slack $wns ps, total negative slack $tns ps"
