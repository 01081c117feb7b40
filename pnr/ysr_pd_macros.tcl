# The two banks of the coefficient store are read through one select per bit into coef_row, so the macros of
# bank 0 and bank 1 that hold the same column are stacked, with the select and the output pins beside them.
# Left to the macro placer, some pairs ended over 300 um apart, and coef_row missed setup.
set macro_gap 4.0

set units [[ord::get_db_tech] getDbUnitsPerMicron]
set core [[ord::get_db_block] getCoreArea]
set core_left [expr { double([$core xMin]) / $units }]
set core_bottom [expr { double([$core yMin]) / $units }]
set core_top [expr { double([$core yMax]) / $units }]

# store macros by bank and column
set store {}
foreach inst [[ord::get_db_block] getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  if { ![regexp {g_store\\?\[(\d)\\?\]\..*g_column\\?\[(\d+)\\?\]} [$inst getName] -> bank column] } {
    error "coefficient store: macro [$inst getName] is not a store column"
  }
  lappend store [list $bank $column $inst]
}
set columns [expr { [llength $store] / 2 }]
set columns_per_edge [expr { ($columns + 1) / 2 }]
set pitch [expr { double([$core dx]) / $units / $columns_per_edge }]

# first half of the columns along the bottom edge and the rest along the top, bank 0 nearest the edge
foreach entry $store {
  lassign $entry bank column inst
  set master [$inst getMaster]
  set width [expr { double([$master getWidth]) / $units }]
  set height [expr { double([$master getHeight]) / $units }]

  # pins face west, into the gap left of each stack
  set slot [expr { $column % $columns_per_edge }]
  set x [expr { $core_left + ($slot + 1) * $pitch - $width }]
  set offset [expr { $bank * ($height + $macro_gap) }]
  if { $column < $columns_per_edge } {
    set y [expr { $core_bottom + $offset }]
  } else {
    set y [expr { $core_top - $height - $offset }]
  }

  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}
