# Sign-off checks of a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $::env(RESULTS_DIR)/6_final.spef

set summary [file join $::env(REPORTS_DIR) signoff.txt]
set out [open $summary w]
set pass 1

proc note {out text} {
  puts $out $text
  puts "pnr: $text"
}

# Count the violations of the router's last iteration
set drc_file [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
if {![file exists $drc_file]} {
  note $out "drc report missing: $drc_file"
  set pass 0
} else {
  set drc_text [read [open $drc_file r]]
  set drc_count [regexp -all -line {^\s*violation type:} $drc_text]
  note $out "drc violations $drc_count"
  if {$drc_count != 0} {
    set pass 0
  }
}

# Check that every signal net with two or more pins has wires
set block [ord::get_db_block]
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
note $out "routed nets $routed unrouted $unrouted"
if {$unrouted != 0 || $routed == 0} {
  set pass 0
}

# Report the worst setup and hold slack of each corner
foreach name $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set ends [find_timing_paths -path_delay $delay -corner $name -group_path_count 1000000 \
      -slack_max 0]
    set worst [find_timing_paths -path_delay $delay -corner $name -group_path_count 1 \
      -sort_by_slack]
    if {[llength $worst] == 0} {
      note $out "$name $check no timed path"
      set pass 0
      continue
    }
    set slack [get_property [lindex $worst 0] slack]
    note $out [format "%s %s worst slack %.2f ps violating endpoints %d" $name $check $slack \
      [llength $ends]]
    if {[llength $ends] != 0 || $slack < 0} {
      set pass 0
    }
    report_checks -path_delay $delay -corner $name -group_path_count 1 -sort_by_slack \
      -fields {slew cap fanout} > [file join $::env(REPORTS_DIR) signoff_${name}_${check}.rpt]
  }
}

note $out [expr {$pass ? "result pass" : "result fail"}]
close $out
