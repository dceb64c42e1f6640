# Fixed macro placement
#
# Every macro of the unit is stacked in columns from the lower left corner of the core, a halo
# apart, and the standard cells fill the rest. It replaces the automatic macro placer, which
# ran for more than 20 minutes on units with one to twenty macros.
set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set x_min [expr {[$core xMin] / double($dbu) + $halo_x}]
set y_min [expr {[$core yMin] / double($dbu) + $halo_y}]
set y_max [expr {[$core yMax] / double($dbu) - $halo_y}]
set x $x_min
set y $y_min
set column_width 0.0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set width  [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]

  # Start a new column when this one is full
  if {$y + $height > $y_max && $y > $y_min} {
    set x [expr {$x + $column_width + 2 * $halo_x}]
    set y $y_min
    set column_width 0.0
  }

  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set y [expr {$y + $height + 2 * $halo_y}]
  set column_width [expr {max($column_width, $width)}]
}
