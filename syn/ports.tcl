# Port delays of one partition against its own netlist

# Read the netlist of make synth
source syn/read_netlist.tcl

# Apply the layout constraints of this unit. The unit and its neighbours share one tree once
# it is built, so the port clock gets no latency of its own here.
set ::env(DESIGN_NAME) $top
source syn/pnr/constraint.sdc
set_clock_latency -source 0 [get_clocks clk_io]
set gates [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"]
if {[llength $gates] > 0} {
  create_generated_clock -name clk_gated -source [get_ports clk_i] -divide_by 1 \
    [get_pins -of_objects $gates -filter "direction == output"]
}
set_false_path -from [get_ports rst_ni]
set_false_path -to [get_pins -hierarchical */RESETN]
set_false_path -to [get_pins -hierarchical */SETN]

# Buffer as placement would
set_max_fanout $::env(SYN_MAX_FANOUT) [current_design]
set_max_transition $::env(SYN_MAX_TRANSITION_PS) [current_design]
set_dont_use $::env(SYN_DONT_USE)
repair_design -pre_placement

# Report the worst slack through the ports of every entry of this unit
set fp [open $out/ports.txt w]
set entries 0
set failing 0
foreach entry $port_delays {
  lassign $entry unit port direction delay reason
  if {$unit ne $top} {
    continue
  }
  incr entries
  set worst ""
  foreach pin [get_ports $port] {
    foreach path_end [find_timing_paths -through $pin -group_path_count 1] {
      set slack [expr {[$path_end slack] * 1e12}]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  if {$worst eq ""} {
    set line "$port $direction $delay no timed path"
    incr failing
  } else {
    set line [format "%s %s %d slack %.1f" $port $direction $delay $worst]
    if {$worst < 0} {
      incr failing
    }
  }
  puts $fp $line
  puts "ports: $line"
}
set wns [sta::worst_slack -max]
puts $fp [format "worst %.1f" $wns]
close $fp
puts [format "ports: %s has %d entries, %d failing, worst setup slack %.1f ps" $top $entries $failing $wns]
if {$failing > 0 || $wns < 0} {
  exit 1
}
