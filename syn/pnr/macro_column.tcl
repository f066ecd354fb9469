# macros in one column on the left of the core, pins facing the centre
set block [ord::get_db_block]
set dbu [expr {double([$block getDefUnits])}]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / $dbu}]
set core_width [expr {([$core xMax] - [$core xMin]) / $dbu}]
set core_bottom [expr {[$core yMin] / $dbu}]
set core_height [expr {([$core yMax] - [$core yMin]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macros {}
set column_height 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros $inst
    set column_height [expr {$column_height + [$master getHeight] / $dbu + 2 * $halo_y}]
  }
}

# The RAM pins sit on one long edge (M4), so the macros are mirrored to turn
# that edge away from the die edge and its port pins.
set x [expr {$core_left + 0.2 * $core_width}]
set y [expr {$core_bottom + 0.5 * ($core_height - $column_height) + $halo_y}]
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros] {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MY
  set y [expr {$y + [[$inst getMaster] getHeight] / $dbu + 2 * $halo_y}]
}
