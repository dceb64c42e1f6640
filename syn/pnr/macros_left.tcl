# Fixed macro placement
#
# Every macro of the unit is stacked in columns from the lower left corner of the core, a halo
# apart, and the standard cells fill the rest. It replaces the automatic macro placer, which
# ran for more than 20 minutes on units with one to twenty macros.
#
# The macros have every signal pin on their left edge. With OLT_MACRO_SIDES set to "both", the
# columns go alternately against the left and the right edge of the core, the left ones mirrored,
# so that every pin edge faces the core and no net crosses more than one other column.
# OLT_MACRO_CHANNEL widens the gap between columns (um) so that cells can sit beside the pins.
set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set sides   [expr {[info exists ::env(OLT_MACRO_SIDES)] ? $::env(OLT_MACRO_SIDES) : "left"}]
set channel [expr {[info exists ::env(OLT_MACRO_CHANNEL)] ? $::env(OLT_MACRO_CHANNEL) : 0.0}]
set x_min [expr {[$core xMin] / double($dbu) + $halo_x}]
set x_max [expr {[$core xMax] / double($dbu) - $halo_x}]
set y_min [expr {[$core yMin] / double($dbu) + $halo_y}]
set y_max [expr {[$core yMax] / double($dbu) - $halo_y}]

# Stack the macros into columns
set columns {}
set column {}
set y $y_min
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set width  [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  if {$y + $height > $y_max && $y > $y_min} {
    lappend columns $column
    set column {}
    set y $y_min
  }
  lappend column [list $inst $width $y]
  set y [expr {$y + $height + 2 * $halo_y}]
}
if {[llength $column] > 0} {
  lappend columns $column
}

# Place the columns against their edges
set left  $x_min
set right $x_max
set index 0
foreach column $columns {
  set column_width 0.0
  foreach entry $column {
    set column_width [expr {max($column_width, [lindex $entry 1])}]
  }
  set gap [expr {2 * $halo_x + $channel}]
  if {$sides eq "both" && $index % 2 == 1} {
    set x [expr {$right - $column_width}]
    set orientation R0
    set right [expr {$x - $gap}]
  } else {
    set x $left
    set orientation [expr {$sides eq "both" ? "MY" : "R0"}]
    set left [expr {$x + $column_width + $gap}]
  }
  foreach entry $column {
    lassign $entry inst width y
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  }
  incr index
}
