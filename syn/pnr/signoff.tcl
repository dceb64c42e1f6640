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

# Return the pin count of the net on a pin or port, or -1 when the name is not found
proc net_pins {name} {
  set pin [get_pins -quiet $name]
  if {[llength $pin] == 1} {
    set net [[sta::sta_to_db_pin $pin] getNet]
  } else {
    set port [get_ports -quiet $name]
    if {[llength $port] != 1} {
      return -1
    }
    set net [[sta::sta_to_db_port $port] getNet]
  }
  if {$net eq "NULL"} {
    return 0
  }
  return [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
}

# Check the unit's cell count in the flow's synthesis against the specification's limit of
# 40,000 cells for one layout. The flow flattens the unit, so its report holds one module.
set stat_file [file join $::env(REPORTS_DIR) synth_stat.txt]
set synth_cells ""
if {[file exists $stat_file]} {
  set handle [open $stat_file r]
  set stat_text [read $handle]
  close $handle
  if {[regexp -all -line {^=== .* ===$} $stat_text] == 1 &&
      [regexp -line "^=== $::env(DESIGN_NAME) ===\$" $stat_text]} {
    regexp -line {^\s*(\d+)\s+(?:\S+\s+)?cells$} $stat_text -> synth_cells
  }
}
if {![string is integer -strict $synth_cells]} {
  note $out "synth cells not found in $stat_file"
  set pass 0
} else {
  note $out "synth cells $synth_cells limit 40000"
  if {$synth_cells > 40000} {
    set pass 0
  }
}

# Check that both corners are timed
foreach corner {WC BC} {
  if {$corner ni $::env(CORNERS)} {
    note $out "corner $corner not timed"
    set pass 0
  }
}

# Check that clk is on clk_i and that no clock is slower than the 480 MHz core clock
set clock_pins {}
set core_clock 0
foreach clock [all_clocks] {
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  set clock_pins [concat $clock_pins $sources]
  set period [get_property $clock period]
  note $out [format "clock %s period %.2f ps sources {%s}" [get_name $clock] $period $sources]
  if {[get_name $clock] eq "clk" && $sources eq "clk_i"} {
    set core_clock 1
  }
  if {![is_number $period] || $period > 1e6 / 480.0} {
    set pass 0
  }
}
if {!$core_clock} {
  note $out "clock clk missing from clk_i"
  set pass 0
}

# Check that every port but the clock input has a minimum and a maximum delay, as written back
# by the timer. A delay with neither option is both.
set written [file join $::env(REPORTS_DIR) $stem.sdc]
write_sdc -no_timestamp $written
set handle [open $written r]
set sdc_lines [split [read $handle] "\n"]
close $handle
set port_limits [dict create]
foreach line $sdc_lines {
  if {[regexp {^set_(?:input|output)_delay \S+ (.*)\[get_ports \{(.+)\}\]$} $line -> options port]} {
    foreach limit {min max} {
      if {[string first "-$limit " $options] >= 0 || ![regexp -- {-min |-max } $options]} {
        dict set port_limits $port $limit 1
      }
    }
  }
}
set ports 0
set lacking {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name in $clock_pins} {
    continue
  }
  incr ports
  foreach limit {min max} {
    if {![dict exists $port_limits $name $limit]} {
      lappend lacking "$name $limit"
    }
  }
}
foreach entry [lrange $lacking 0 9] {
  note $out "port delay missing: $entry"
}
note $out "ports $ports missing delays [llength $lacking]"
if {$ports == 0 || [llength $lacking] != 0} {
  set pass 0
}

# Check the constraints for unclocked registers, unconstrained endpoints, loops and ports
# without delays, reported in the log
if {[check_setup -verbose]} {
  note $out "timing setup checks pass"
} else {
  note $out "timing setup checks fail, see the log"
  set pass 0
}

# Check that the SPEF annotated every driver of a net with loads
sta::with_output_to_variable annotation { report_parasitic_annotation -report_unannotated }
set annotation_lines [split $annotation "\n"]
set unloaded 0
set unannotated 0
set partial ""
set section ""
foreach line $annotation_lines {
  if {[regexp {^Found (\d+) unannotated drivers\.$} $line]} {
    set section unannotated
  } elseif {[regexp {^Found (\d+) partially unannotated drivers\.$} $line -> partial]} {
    set section partial
  } elseif {$section eq "unannotated" && [string trim $line] ne ""} {
    set pins [net_pins [string trim $line]]
    if {$pins == 0 || $pins == 1} {
      incr unloaded
    } else {
      incr unannotated
    }
  }
}
if {$partial eq ""} {
  note $out "parasitic annotation report not parsed"
  set pass 0
} else {
  note $out "unannotated drivers $unannotated partially $partial without loads $unloaded"
  if {$unannotated != 0 || $partial != 0} {
    set pass 0
  }
}

# Check that every port delay entry of this unit reached its ports, as written back by the
# timer. A later entry on the same port overrides an earlier one.
if {$retime} {
  note $out "constraints $::env(SDC_FILE)"
  set pattern {^set_(input|output)_delay (\S+) -clock \[get_clocks \{clk_io\}\] -max }
  append pattern {-add_delay \[get_ports \{(.+)\}\]$}
  set applied [dict create]
  foreach line $sdc_lines {
    if {[regexp $pattern $line -> kind delay port]} {
      dict set applied "$kind $port" $delay
    }
  }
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
  # A report with text but no violation line has a format this check does not read
  if {$drc_count == 0 && [string trim $drc_text] ne ""} {
    note $out "drc report not parsed"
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
