# Core clock and port timing at 480 MHz (ASAP7 units are picoseconds)

set period $::env(SYN_PERIOD_PS)
create_clock -name clk -period $period [get_ports clk_i]

# Ports are registered on both sides; allow a third of the cycle outside
set io_delay [expr {$period / 3.0}]
set_input_delay -clock clk -max $io_delay [delete_from_list [all_inputs] [get_ports {clk_i rst_ni time_mark_i}]]
set_input_delay -clock clk -min 0 [delete_from_list [all_inputs] [get_ports {clk_i rst_ni time_mark_i}]]
set_output_delay -clock clk -max $io_delay [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
set_load 2.0 [all_outputs]

# Time data pins only, because the reset tree is not buffered before placement
set_false_path -from [get_ports rst_ni]
set_false_path -to [get_pins -hierarchical */RESETN]
set_false_path -to [get_pins -hierarchical */SETN]

# The time mark passes a two-flop synchronizer
set_false_path -from [get_ports time_mark_i]
