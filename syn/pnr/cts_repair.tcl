# Timing repair after clock tree synthesis
#
# The flow's own repair at this step is skipped (SKIP_CTS_REPAIR_TIMING) and done here instead,
# once clk_io carries the insertion delay of the tree just built. The table entry of
# constraint.sdc is only a starting value, so a unit whose tree differs from it is no longer
# repaired against a neighbour's clock edge that no tree of its own would give.
source $::env(OLT_PNR_DIR)/tree.tcl

set io_corner BC
if {[info exists ::env(OLT_IO_CORNER)]} {
  set io_corner $::env(OLT_IO_CORNER)
}

# Measure the new tree at the repair corner
set_propagated_clock [get_clocks clk]
lassign [tree_stats $io_corner] count mean low high bad
if {$count == 0 || [llength $bad] != 0} {
  error "pnr: insertion delay at $io_corner not measured ($count sinks, [llength $bad] unparsable)"
}
set_clock_latency -source [format "%.2f" $mean] [get_clocks clk_io]
puts [format "pnr: clk_io source latency %.2f ps, the %s tree (%.2f to %.2f ps, %d sinks)" \
  $mean $io_corner $low $high $count]

# Repair and legalize as the flow's step would. At the other corner the ports are repaired
# against this corner's edge, which over-repairs input hold at WC by the difference of the
# trees, so the resizer may add more buffers than its default limit.
set reference [expr {[info exists ::env(OLT_IO_REFERENCE)] && $::env(OLT_IO_REFERENCE) eq "1"}]
if {$reference} {
  source $::env(OLT_PNR_DIR)/io_reference.tcl
  io_to_reference [io_reference_choose]
}
repair_timing_helper -max_buffer_percent $::env(OLT_CTS_MAX_BUFFER_PERCENT)
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose
if {$reference} {
  io_to_table
}
