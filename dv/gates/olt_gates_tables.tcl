# Tables of the combinational cells against the gates of their models

yosys -import

# Keep the models as read under their own names
read_verilog $::env(GATES_CELLS)
set cells [tee -q -s result.string select -list-mod *]
foreach cell $cells {
  yosys rename $cell gold_$cell
}

# Map a second copy to tables as olt_gates_flat.tcl does
read_verilog $::env(GATES_CELLS)
techmap gold_* %n
abc -lut 6 gold_* %n
opt_clean

# Prove each cell equal to its model
foreach cell $cells {
  equiv_make gold_$cell $cell equal_$cell
  equiv_simple equal_$cell
}
equiv_status -assert equal_*
puts "gates: [llength $cells] cell tables equal to their models"
