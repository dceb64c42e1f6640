# Port delays back on clk_io before the routed unit is written
source $::env(OLT_PNR_DIR)/io_reference.tcl
io_to_table
