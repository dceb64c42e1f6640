# Core clock and port timing at 480 MHz (ASAP7 units are picoseconds)

set period 2083
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 20 [get_clocks clk]

# Neighbouring units sit on the same balanced clock tree as this unit, so their flops see this
# unit's own insertion delay. The virtual clock clk_io carries that delay as source latency.
# One constraint file cannot give each corner its own latency, so the flow repairs against the
# value of OLT_IO_CORNER (the fast corner by default, where port hold is tight) and
# syn/pnr/signoff.tcl times each corner with the insertion delay measured on the routed tree.
#
# Insertion delay of each unit's own tree at the slow (WC) and fast (BC) corners. Units without
# an entry take the trees of the earlier small-unit layouts (about 300 ps slow, 150 ps fast).
array set io_latency {
  default,WC 300
  default,BC 150
}

# Mean insertion delay of each unit's own tree, from the sign-off summary of make pnr. The
# olt_codemem entry is its tree after global routing, timed with placement parasitics, because
# its first layout stopped in the detailed route.
array set io_latency {
  olt_regs,WC 81
  olt_regs,BC 43
  olt_time,WC 146
  olt_time,BC 83
  olt_codemem,WC 412
  olt_codemem,BC 299
  olt_dma,WC 410
  olt_dma,BC 219
  olt_dfe,WC 178
  olt_dfe,BC 105
  olt_acqbuf,WC 397
  olt_acqbuf,BC 216
}
# olt_acq (64 cells): its first layout's tree after clock tree synthesis was about 690 ps deep
# at the slow corner; the fast-corner figure is that depth scaled by olt_codemem's fast/slow
# ratio (0.73), until a routed tree of olt_acq is measured
array set io_latency {
  olt_acq,WC 690
  olt_acq,BC 500
}
set io_corner BC
if {[info exists ::env(OLT_IO_CORNER)]} {
  set io_corner $::env(OLT_IO_CORNER)
}
set io_key default,$io_corner
if {[info exists ::env(DESIGN_NAME)] && [info exists io_latency($::env(DESIGN_NAME),$io_corner)]} {
  set io_key $::env(DESIGN_NAME),$io_corner
}
create_clock -name clk_io -period $period
set_clock_latency -source $io_latency($io_key) [get_clocks clk_io]
set_clock_uncertainty 20 [get_clocks clk_io]

# Ports are registered on both sides, so allow a third of the cycle outside and 30 ps at
# least, the clock-to-output delay of a neighbouring flop less its hold time
set io_max [expr {$period / 3.0}]
set io_min 30
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_io -max $io_max $inputs
set_input_delay -clock clk_io -min $io_min $inputs
set_output_delay -clock clk_io -max $io_max [all_outputs]
set_output_delay -clock clk_io -min $io_min [all_outputs]
set_load 2.0 [all_outputs]
