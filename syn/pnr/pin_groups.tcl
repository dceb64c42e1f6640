# Pin groups placed side by side

# An output that a unit forms from a few inputs with little of the cycle left inside gets those
# input pins placed next to it, so that the path inside is a short wire. Each bit of a listed
# output is grouped with the input port bits in its fan-in, and groups that share an input are
# merged.
set pin_group_outputs {
  olt_ctx_shared {kill_o}
  olt_loop_engine {cordic_req_o commit_taken_o}
}

if {[dict exists $pin_group_outputs $::env(DESIGN_NAME)]} {
  # Collect the input bits in the fan-in of every output bit
  set groups {}
  foreach name [dict get $pin_group_outputs $::env(DESIGN_NAME)] {
    set outputs [get_ports -quiet $name]
    if {[llength $outputs] == 0} {
      error "pin_groups.tcl: $::env(DESIGN_NAME) has no port $name"
    }
    foreach output $outputs {
      set inputs {}
      foreach start [get_fanin -to $output -startpoints_only -flat] {
        set start_name [get_full_name $start]
        if {[string first / $start_name] < 0 && $start_name ne "clk_i" &&
            [llength [get_ports -quiet $start_name]] == 1} {
          lappend inputs $start_name
        }
      }
      if {[llength $inputs] != 0} {
        lappend groups [list $inputs [list [get_full_name $output]]]
      }
    }
  }

  # Merge the groups that share an input
  set merged {}
  foreach group $groups {
    lassign $group inputs outputs
    set rest {}
    foreach other $merged {
      lassign $other other_inputs other_outputs
      set shared 0
      foreach pin $inputs {
        if {$pin in $other_inputs} {
          set shared 1
          break
        }
      }
      if {$shared} {
        set inputs [lsort -unique [concat $inputs $other_inputs]]
        set outputs [concat $other_outputs $outputs]
      } else {
        lappend rest $other
      }
    }
    set merged $rest
    lappend merged [list $inputs $outputs]
  }

  foreach group $merged {
    lassign $group inputs outputs
    set pins [concat [lsort -dictionary -unique $inputs] $outputs]
    set_io_pin_constraint -group -order -pin_names $pins
    puts "pnr: pin group [join $pins { }]"
  }
}
