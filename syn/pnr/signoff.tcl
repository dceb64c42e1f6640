# Sign-off checks of a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
source $::env(OLT_PNR_DIR)/tree.tcl

# With OLT_RETIME set, time the layout against the present constraint file in place of the one
# that the flow wrote with it, and write retime.txt and its reports beside the sign-off files
set retime [expr {[info exists ::env(OLT_RETIME)] && $::env(OLT_RETIME) ne "0"}]
set stem [expr {$retime ? "retime" : "signoff"}]
if {$retime} {
  source_env_var_if_exists PLATFORM_TCL
  source $::env(SCRIPTS_DIR)/read_liberty.tcl
  read_db {*}[hier_options] $::env(RESULTS_DIR)/6_final.odb
  read_sdc $::env(SDC_FILE)
} else {
  load_design 6_final.odb 6_final.sdc
}
set_propagated_clock [all_clocks]
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $::env(RESULTS_DIR)/6_final.spef

set summary [file join $::env(REPORTS_DIR) $stem.txt]
set out [open $summary w]
set pass 1

proc note {out text} {
  puts $out $text
  puts "pnr: $text"
}

proc is_number {value} {
  return [string is double -strict $value]
}

# Check that every port delay entry of this unit reached its ports, as written back by the
# timer. A later entry on the same port overrides an earlier one.
if {$retime} {
  note $out "constraints $::env(SDC_FILE)"
  set written [file join $::env(REPORTS_DIR) retime.sdc]
  write_sdc -no_timestamp $written
  set pattern {^set_(input|output)_delay (\S+) -clock \[get_clocks \{clk_io\}\] -max }
  append pattern {-add_delay \[get_ports \{(.+)\}\]$}
  set applied [dict create]
  set handle [open $written r]
  foreach line [split [read $handle] "\n"] {
    if {[regexp $pattern $line -> kind delay port]} {
      dict set applied "$kind $port" $delay
    }
  }
  close $handle
  set expected [dict create]
  set entries 0
  foreach entry $port_delays {
    lassign $entry unit port direction delay reason
    if {$unit ne $::env(DESIGN_NAME)} {
      continue
    }
    incr entries
    set kind [expr {$direction eq "in" ? "input" : "output"}]
    foreach pin [get_ports $port] {
      dict set expected "$kind [get_full_name $pin]" $delay
    }
  }
  set missed 0
  dict for {key delay} $expected {
    if {![dict exists $applied $key] || abs([dict get $applied $key] - $delay) > 0.01} {
      note $out "port delay not applied: $key table $delay"
      incr missed
    }
  }
  note $out "port entries $entries ports [dict size $expected] not applied $missed"
  if {$missed != 0} {
    set pass 0
  }
}

# Count the violations of the router's last iteration
set drc_file [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
if {![file exists $drc_file]} {
  note $out "drc report missing: $drc_file"
  set pass 0
} else {
  set drc_handle [open $drc_file r]
  set drc_text [read $drc_handle]
  close $drc_handle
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

# Count the clock pins of every register and macro
set sink_names [dict create]
foreach pin [all_registers -clock_pins] {
  dict set sink_names [get_full_name $pin] 1
}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    foreach pin [get_pins -quiet [$inst getName]/*] {
      if {[get_property $pin is_register_clock]} {
        dict set sink_names [get_full_name $pin] 1
      }
    }
  }
}
set sink_count [dict size $sink_names]

set clk_io [get_clocks -quiet clk_io]
if {[llength $clk_io] == 0} {
  note $out "virtual clock clk_io missing from the constraints"
  set pass 0
}

foreach name $::env(CORNERS) {
  # Measure the insertion delay of the routed tree at this corner
  lassign [tree_stats $name] count mean low high bad
  foreach entry $bad {
    note $out "$name unparsable clock arrival $entry"
    set pass 0
  }
  if {$count == 0} {
    note $out "$name insertion delay not measured"
    set pass 0
    continue
  }
  note $out [format "%s insertion delay mean %.2f ps min %.2f ps max %.2f ps sinks %d of %d" \
    $name $mean $low $high $count $sink_count]
  report_clock_latency -clocks clk -scenes $name \
    > [file join $::env(REPORTS_DIR) ${stem}_${name}_latency.rpt]

  # Time the ports of this corner against its own insertion delay
  if {[llength $clk_io] == 0} {
    continue
  }
  set_clock_latency -source [format "%.2f" $mean] $clk_io
  note $out [format "%s clk_io source latency %.2f ps" $name $mean]

  foreach {delay check} {max setup min hold} {
    set worst [find_timing_paths -path_delay $delay -corner $name -group_path_count 1 \
      -sort_by_slack]
    if {[llength $worst] == 0} {
      note $out "$name $check no timed path"
      set pass 0
      continue
    }
    set slack [get_property [lindex $worst 0] slack]
    if {![is_number $slack]} {
      note $out "$name $check unparsable slack '$slack'"
      set pass 0
      continue
    }
    set failing 0
    foreach path [find_timing_paths -path_delay $delay -corner $name \
                    -group_path_count 1000000 -slack_max 0] {
      if {[get_property $path slack] < 0} {
        incr failing
      }
    }
    note $out [format "%s %s worst slack %.2f ps violating endpoints %d" $name $check $slack \
      $failing]
    if {$failing != 0 || $slack < 0} {
      set pass 0
    }
    report_checks -path_delay $delay -corner $name -group_path_count 1 -sort_by_slack \
      -fields {slew cap fanout} > [file join $::env(REPORTS_DIR) ${stem}_${name}_${check}.rpt]
  }
}

note $out [expr {$pass ? "result pass" : "result fail"}]
close $out
