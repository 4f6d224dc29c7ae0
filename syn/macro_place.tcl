# The register files stand in one column at the right edge of the core, pins toward the logic.
# Packed side by side, each faced its neighbour across the halo alone and the router could not
# bring their pins out.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set macros [lsort [lmap inst [find_macros] { $inst getName }]]

set master [[$block findInst [lindex $macros 0]] getMaster]
set width [expr { [$master getWidth] / double($dbu) }]
set height [expr { [$master getHeight] / double($dbu) }]
set core_height [expr { ([$core yMax] - [$core yMin]) / double($dbu) }]
set gap [expr { ($core_height - [llength $macros] * $height) / ([llength $macros] + 1) }]

set x [expr { [$core xMax] / double($dbu) - $width - 2 }]
set y [expr { [$core yMin] / double($dbu) + $gap }]
foreach name $macros {
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  set y [expr { $y + $height + $gap }]
}
