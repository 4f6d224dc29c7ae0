# The M6 supply straps that cross a register file's pin edge are cut back, 1 um into the channel
# and 2 um over the macro. Under an unbroken strap the pins there had to share the one M5 track
# on the pin edge to reach M6, and the router left spacing violations and shorts on it. The straps
# between the macros stay whole and feed the M5 straps over the macros.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set into_channel [expr { round(1.0 * $dbu) }]
set over_macro [expr { round(2.0 * $dbu) }]

proc crosses_window {shape window} {
  lassign $shape x0 y0 x1 y1
  lassign $window left bottom right top
  expr { $x0 < $left && $x1 > $right && $y1 > $bottom && $y0 < $top }
}

set windows {}
foreach inst [find_macros] {
  set box [$inst getBBox]
  set edge [$box xMin]
  lappend windows [list [expr { $edge - $into_channel }] [$box yMin] \
    [expr { $edge + $over_macro }] [$box yMax]]
}

# straps
set cuts 0
foreach name {VDD VSS} {
  foreach swire [[$block findNet $name] getSWires] {
    foreach strap [$swire getWires] {
      if {[$strap isVia] || [[$strap getTechLayer] getName] ne "M6"} { continue }
      set shape [list [$strap xMin] [$strap yMin] [$strap xMax] [$strap yMax]]
      foreach window $windows {
        if {![crosses_window $shape $window]} { continue }
        set layer [$strap getTechLayer]
        set type [$strap getWireShapeType]
        set direction [$strap getDirection]
        odb::dbSBox_destroy $strap
        lassign $shape x0 y0 x1 y1
        lassign $window left bottom right top
        odb::dbSBox_create $swire $layer $x0 $y0 $left $y1 $type $direction
        odb::dbSBox_create $swire $layer $right $y0 $x1 $y1 $type $direction
        incr cuts
        break
      }
    }
  }
}

# supply pins drawn on the straps
foreach name {VDD VSS} {
  set port [$block findBTerm $name]
  if {$port eq "NULL"} { continue }
  foreach pin [$port getBPins] {
    foreach pin_box [$pin getBoxes] {
      if {[[$pin_box getTechLayer] getName] ne "M6"} { continue }
      set shape [list [$pin_box xMin] [$pin_box yMin] [$pin_box xMax] [$pin_box yMax]]
      foreach window $windows {
        if {![crosses_window $shape $window]} { continue }
        set layer [$pin_box getTechLayer]
        odb::dbBox_destroy $pin_box
        lassign $shape x0 y0 x1 y1
        lassign $window left bottom right top
        odb::dbBox_create $pin $layer $x0 $y0 $left $y1
        odb::dbBox_create $pin $layer $right $y0 $x1 $y1
        break
      }
    }
  }
}

puts "pin edge straps: $cuts M6 straps cut back from the register files' pin edges"
