# Fixed placement of the memory macros of a Jerez-ICE unit (the flow's MACRO_PLACEMENT_TCL,
# sourced in the floorplan's macro step). Every ASAP7 fakeram and fakeregfile macro has all its
# signal pins on its left edge (x = 0 in its LEF), so a macro stands in a column at the right edge
# of the core unrotated (R0, pins facing left into the core) or at the left edge mirrored (MY,
# pins facing right into the core). Macros go to the column with less height used, in name
# order, a halo apart; no pin edge faces another macro or the die edge. A column that would leave
# the core stops the run (the core is too small for this placement: raise its area).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# Height used in each column, from the bottom of the core
set used(right) [expr {$core_ly + $halo_y}]
set used(left)  [expr {$core_ly + $halo_y}]
foreach entry $macros {
  lassign $entry name inst
  set master [$inst getMaster]
  set w [expr {double([$master getWidth]) / $dbu}]
  set h [expr {double([$master getHeight]) / $dbu}]
  set side [expr {$used(right) <= $used(left) ? "right" : "left"}]
  set y $used($side)
  if {$y + $h + $halo_y > $core_uy} {
    error "macro_place.tcl: $name ($w x $h um) does not fit in the $side column of the core\
      ($core_lx $core_ly $core_ux $core_uy)"
  }
  if {$side eq "right"} {
    set x [expr {$core_ux - $halo_x - $w}]
    set orient R0
  } else {
    set x [expr {$core_lx + $halo_x}]
    set orient MY
  }
  # The channel between two macros of a column is two halos wide, as the placer keeps it
  set used($side) [expr {$y + $h + 2 * $halo_y}]
  puts "macro_place.tcl: $name [$master getName] at ($x, $y) $orient, pins facing the core"
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
}
puts "macro_place.tcl: [llength $macros] macros placed"
