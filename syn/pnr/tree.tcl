# Clock tree insertion delay

# Read the propagated clock arrival at every register and macro clock pin of one corner. The
# capture clock path of each hold check ends at such a pin, so every sink with a timed input
# is seen. With max, the capture clocks of the setup checks give the early arrivals instead.
proc sink_arrivals {corner {delay min}} {
  set arrivals [dict create]
  set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1000000 \
    -endpoint_path_count 1]
  foreach end $ends {
    set clock_path [$end target_clk_path]
    if {$clock_path eq "NULL"} {
      continue
    }
    set pin [get_full_name [$clock_path pin]]
    if {![dict exists $arrivals $pin]} {
      dict set arrivals $pin [sta::time_sta_ui [$clock_path arrival]]
    }
  }
  return $arrivals
}

# Return the count, mean, minimum and maximum of the arrivals, and the pins whose arrival does
# not parse
proc tree_stats {corner} {
  set count 0
  set total 0.0
  set low ""
  set high ""
  set bad {}
  dict for {pin arrival} [sink_arrivals $corner] {
    if {![string is double -strict $arrival]} {
      lappend bad "$pin '$arrival'"
      continue
    }
    incr count
    set total [expr {$total + $arrival}]
    if {$low eq "" || $arrival < $low} {
      set low $arrival
    }
    if {$high eq "" || $arrival > $high} {
      set high $arrival
    }
  }
  set mean [expr {$count ? $total / $count : 0.0}]
  return [list $count $mean $low $high $bad]
}

# Name the kind of clock sink behind a pin: a macro, a clock gate, a flop behind a clock gate or
# a free flop. The walk follows the clock net up through buffers and inverters to the clock port.
# A driver with more than one input that is not a clock gate gives an empty kind.
proc sink_kind {pin_name} {
  set pin [get_pins $pin_name]
  set iterm [sta::sta_to_db_pin $pin]
  set master [[$iterm getInst] getMaster]
  if {[$master isBlock]} {
    return macro
  }
  if {[string match ICG* [$master getName]]} {
    return gate
  }
  set net [$iterm getNet]
  for {set depth 0} {$depth < 200} {incr depth} {
    if {$net eq "NULL"} {
      return ""
    }
    set driver [$net getFirstOutput]
    if {$driver eq "NULL"} {
      return free
    }
    set inst [$driver getInst]
    if {[string match ICG* [[$inst getMaster] getName]]} {
      return gated
    }
    set inputs {}
    foreach term [$inst getITerms] {
      if {[$term isInputSignal]} {
        lappend inputs $term
      }
    }
    if {[llength $inputs] != 1} {
      return ""
    }
    set net [[lindex $inputs 0] getNet]
  }
  return ""
}

# Return, for each kind of sink, the count, sum, minimum and maximum arrival of one corner,
# and the pins whose arrival or kind could not be read
proc tree_kinds {corner} {
  set bad {}
  foreach kind {free gated macro gate} {
    dict set stats $kind [list 0 0.0 "" ""]
  }
  dict for {pin arrival} [sink_arrivals $corner] {
    set kind [sink_kind $pin]
    if {$kind eq "" || ![string is double -strict $arrival]} {
      lappend bad "$pin '$kind' '$arrival'"
      continue
    }
    lassign [dict get $stats $kind] count total low high
    incr count
    set total [expr {$total + $arrival}]
    if {$low eq "" || $arrival < $low} {
      set low $arrival
    }
    if {$high eq "" || $arrival > $high} {
      set high $arrival
    }
    dict set stats $kind [list $count $total $low $high]
  }
  return [list $stats $bad]
}
