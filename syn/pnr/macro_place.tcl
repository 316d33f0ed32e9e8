# Macros are stacked in one column at the left edge of the core, with their
# pins toward the cells, and only the macros that do not fit go to a second
# column at the right edge. Placed freely, a macro's pins could face the back
# of its neighbour across a channel of 2 um or so, and the router left
# hundreds of violations at those pin columns. A right-hand column, facing
# left, left 816 violations along its pins where the left column had none,
# so the floorplan is sized for one column.

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

# side of the master that holds the signal pins
proc pins_on_left {master} {
  set sum 0.0
  set count 0
  foreach mterm [$master getMTerms] {
    if {[lsearch -exact {POWER GROUND} [$mterm getSigType]] >= 0} {
      continue
    }
    set box [$mterm getBBox]
    set sum [expr {$sum + ([$box xMin] + [$box xMax]) / 2.0}]
    incr count
  }
  return [expr {$count > 0 && $sum / $count < [$master getWidth] / 2.0}]
}

set core_left [expr {double([$core xMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]
set next_y(left) [expr {double([$core yMin]) / $dbu + $halo_y}]
set next_y(right) $next_y(left)

set side left
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros] {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set left_pins [pins_on_left $master]

  if {$side eq "left" && $next_y(left) + $height + $halo_y > $core_top} {
    set side right
  }

  if {$side eq "left"} {
    set x [expr {$core_left + $halo_x}]
    set orientation [expr {$left_pins ? "MY" : "R0"}]
  } else {
    set x [expr {$core_right - $halo_x - $width}]
    set orientation [expr {$left_pins ? "R0" : "MY"}]
  }

  place_macro -macro_name [$inst getName] -location [list $x $next_y($side)] \
    -orientation $orientation
  set next_y($side) [expr {$next_y($side) + $height + 2 * $halo_y}]
}
