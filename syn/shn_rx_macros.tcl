# Ingress beat RAM placement

# Place the tiles in a row along the bottom edge
# Each tile has all its pins on its left edge, so every tile faces left into a channel of its
# own. The macro placer put two tiles pin side to pin side 4 um apart, and about 300 nets had to
# leave that gap.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set tiles {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    regexp {g_column\\?\[([0-9]+)\\?\]} [$inst getName] -> column
    lappend tiles [list $column $inst]
  }
}
set tiles [lsort -integer -index 0 $tiles]

# Spread the tiles over the core width
set core_left [expr {double([$core xMin]) / $micron}]
set core_width [expr {double([$core dx]) / $micron}]
set pitch [expr {$core_width / [llength $tiles]}]
set bottom [expr {double([$core yMin]) / $micron + 2.0}]
foreach tile $tiles {
  lassign $tile column inst
  set width [expr {double([[$inst getMaster] getWidth]) / $micron}]
  set x [expr {$core_left + ($column + 1) * $pitch - $width - 2.0}]
  place_macro -macro_name [$inst getName] -location [list $x $bottom] -orientation R0
}
