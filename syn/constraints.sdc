# Core clock and port timing at 480 MHz (ASAP7 units are picoseconds)

set period $::env(SYN_PERIOD_PS)
create_clock -name clk -period $period [get_ports clk_i]

# Carry the clock through every integrated clock gate
set gates [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"]
if {[llength $gates] > 0} {
  create_generated_clock -name clk_gated -source [get_ports clk_i] -divide_by 1 \
    [get_pins -of_objects $gates -filter "direction == output"]
}

# Ports are registered on both sides; allow a third of the cycle outside
set io_delay [expr {$period / 3.0}]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni time_mark_i}]]
set_input_delay -clock clk -max $io_delay $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $io_delay [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
set_load 2.0 [all_outputs]

# Time data pins only, because the reset tree is built in layout
set_false_path -from [get_ports rst_ni]
set_false_path -to [get_pins -hierarchical */RESETN]
set_false_path -to [get_pins -hierarchical */SETN]

# The time mark passes a two-flop synchronizer
set_false_path -from [get_ports -quiet time_mark_i]
