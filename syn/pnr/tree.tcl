# Clock tree insertion delay

# Read the propagated clock arrival at every register and macro clock pin of one corner. The
# capture clock path of each hold check ends at such a pin, so every sink with a timed input
# is seen.
proc sink_arrivals {corner} {
  set arrivals [dict create]
  set ends [find_timing_paths -path_delay min -corner $corner -group_path_count 1000000 \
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
