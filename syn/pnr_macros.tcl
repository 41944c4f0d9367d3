# Macro rows of a layout unit

# Place the macros in a row along the bottom of the core and, if that fills, a row along the
# top, each mirrored so that its pins face the channel on its right. The macros have all their
# pins on one narrow side, and where the macro placer left that side a few microns from the
# next macro the router could not reach every pin.
set channel 10.0
set margin 2.0

set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / $dbu}]
set core_ly [expr {[$core yMin] / $dbu}]
set core_ux [expr {[$core xMax] / $dbu}]
set core_uy [expr {[$core yMax] / $dbu}]

# Gather the macros in name order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# Fill the bottom row, then the top row
set row 0
set x [expr {$core_lx + $margin}]
foreach entry $macros {
  lassign $entry name inst
  set width [expr {[[$inst getMaster] getWidth] / $dbu}]
  set height [expr {[[$inst getMaster] getHeight] / $dbu}]
  if {$x + $width + $channel > $core_ux} {
    incr row
    set x [expr {$core_lx + $margin}]
  }
  if {$row > 1} {
    error "pnr_macros: the macros do not fit in two rows of the core"
  }
  if {$row == 0} {
    set y [expr {$core_ly + $margin}]
  } else {
    set y [expr {$core_uy - $margin - $height}]
  }
  place_macro -macro_name $name -location [list $x $y] -orientation MY
  set x [expr {$x + $width + $channel}]
}
