# Port delays against a clock pin of the unit's own tree, for timing repair

# The table of constraint.sdc times every port against clk_io, whose source latency is the
# unit's mean insertion delay at one corner. The resizer sees that one latency at both corners,
# so at the slow corner it repairs input hold against an edge up to 200 ps earlier than any
# neighbour's tree would give and fills the input paths with hold buffers. During repair the
# port delays are therefore moved to clk itself, referenced to the clock pin of the flop whose
# early arrival is closest to the mean insertion delay at every corner, and moved back to
# clk_io afterwards, so that the constraints written with the layout are the table's.
source $::env(OLT_PNR_DIR)/tree.tcl

# Choose the reference flop and record it for the later repair steps
proc io_reference_choose {} {
  set flops [dict create]
  foreach pin [all_registers -clock_pins] {
    dict set flops [get_full_name $pin] 1
  }
  set scores [dict create]
  foreach corner $::env(CORNERS) {
    lassign [tree_stats $corner] count mean low high bad
    if {$count == 0 || [llength $bad] != 0} {
      error "io_reference: insertion delay at $corner not measured"
    }
    dict set means $corner $mean
    dict for {pin arrival} [sink_arrivals $corner max] {
      if {![dict exists $flops $pin] || ![string is double -strict $arrival]} {
        continue
      }
      dict lappend scores $pin [expr {abs($arrival - $mean) / $mean}]
      dict set early $pin $corner $arrival
    }
  }
  set best ""
  set best_score ""
  set corners [llength $::env(CORNERS)]
  dict for {pin list} $scores {
    if {[llength $list] != $corners} {
      continue
    }
    set score [tcl::mathop::+ {*}$list]
    if {$best eq "" || $score < $best_score} {
      set best $pin
      set best_score $score
    }
  }
  if {$best eq ""} {
    error "io_reference: no flop clock pin timed at every corner"
  }
  foreach corner $::env(CORNERS) {
    puts [format "pnr: io reference %s at %s early %.2f ps, mean insertion %.2f ps" $best $corner \
      [dict get $early $best $corner] [dict get $means $corner]]
  }
  set handle [open [file join $::env(RESULTS_DIR) io_reference.txt] w]
  puts $handle $best
  close $handle
  return $best
}

proc io_reference_read {} {
  set name [file join $::env(RESULTS_DIR) io_reference.txt]
  if {![file exists $name]} {
    error "io_reference: $name missing, clock tree synthesis did not choose a reference"
  }
  set handle [open $name r]
  set pin [string trim [read $handle]]
  close $handle
  if {[llength [get_pins -quiet $pin]] != 1} {
    error "io_reference: reference pin $pin not found"
  }
  return $pin
}

# Read back every port delay of the unit as the timer holds it
proc io_port_delays {clock} {
  set name [file join $::env(RESULTS_DIR) io_reference.sdc]
  write_sdc -no_timestamp -digits 6 $name
  set pattern {^set_(input|output)_delay (\S+) -clock \[get_clocks \{(\S+)\}\] -(min|max) }
  append pattern {-add_delay (?:-reference_pin \[get_pins \{(.+?)\}\] )?\[get_ports \{(.+)\}\]$}
  set delays {}
  set handle [open $name r]
  foreach line [split [read $handle] "\n"] {
    if {![regexp {^set_(input|output)_delay } $line]} {
      continue
    }
    if {![regexp $pattern $line -> kind delay line_clock minmax reference port]} {
      close $handle
      error "io_reference: port delay not parsed: $line"
    }
    if {$line_clock ne $clock} {
      close $handle
      error "io_reference: port delay on clock $line_clock, expected $clock: $line"
    }
    lappend delays [list $kind $minmax $delay $port]
  }
  close $handle
  file delete $name
  if {[llength $delays] == 0} {
    error "io_reference: no port delay on $clock"
  }
  return $delays
}

proc io_ports {} {
  return [list [delete_from_list [all_inputs] [get_ports clk_i]] [all_outputs]]
}

# Move the port delays from clk_io to clk at the reference pin
proc io_to_reference {pin} {
  set delays [io_port_delays clk_io]
  set reference [get_pins $pin]
  foreach entry $delays {
    lassign $entry kind minmax delay port
    set_${kind}_delay -clock clk -reference_pin $reference -$minmax -add_delay $delay \
      [get_ports $port]
  }
  lassign [io_ports] inputs outputs
  unset_input_delay -clock clk_io $inputs
  unset_output_delay -clock clk_io $outputs
  puts "pnr: [llength $delays] port delays referenced to $pin for repair"
}

# Move them back to clk_io, as the table gives them
proc io_to_table {} {
  set delays [io_port_delays clk]
  foreach entry $delays {
    lassign $entry kind minmax delay port
    set_${kind}_delay -clock clk_io -$minmax -add_delay $delay [get_ports $port]
  }
  lassign [io_ports] inputs outputs
  unset_input_delay -clock clk $inputs
  unset_output_delay -clock clk $outputs
  puts "pnr: [llength $delays] port delays back on clk_io"
}
