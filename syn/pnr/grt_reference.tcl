# Port delays at the reference pin for the repair after global routing
source $::env(OLT_PNR_DIR)/io_reference.tcl
set_propagated_clock [get_clocks clk]
io_to_reference [io_reference_read]
