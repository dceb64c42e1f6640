# Core clock and port timing at 480 MHz (ASAP7 units are picoseconds)

set period 2083
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 20 [get_clocks clk]

# Time the ports against the flops of the neighbouring units, which sit on the same clock
# tree but outside this layout. Their clock is a virtual clock with the insertion delay of a
# unit tree at the slow corner, so that hold is not fixed against an ideal edge that no
# neighbour sees. The same 300 ps holds at the fast corner, where a unit tree is about 150 ps.
create_clock -name clk_io -period $period
set_clock_latency -source 300 [get_clocks clk_io]
set_clock_uncertainty 20 [get_clocks clk_io]

# Check output hold with 50 ps more uncertainty. The capture clock of an output is modelled, so
# only the launching tree moves when the layout is routed, and in a first run the detailed route
# shortened it by about 40 ps at the fast corner after the last hold repair.
set_clock_uncertainty -setup 20 -from [get_clocks clk] -to [get_clocks clk_io]
set_clock_uncertainty -hold 70 -from [get_clocks clk] -to [get_clocks clk_io]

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
