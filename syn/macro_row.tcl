# Macros of a layout block in one row

# Place every macro in one row across the middle of the core, all facing one way
#
# The macro placer packed the read return buffer of jpm_mem_port with the pin edges of
# neighbouring macros facing each other across channels of 2 um and less, and the
# router left over a thousand spacing violations at those pins. In one row with the
# pins on the left, each channel between macros has pins on one side only. The macros
# are fixed, so the macro placer leaves them where they are.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# Collect the macros in name order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

if {[llength $macros] > 0} {
  # Keep room between neighbours for the wires to their pins
  set gap [expr {round(12.0 * $dbu)}]

  # Keep the M4 pins on their tracks and the edges on a common grid of sites and tracks
  set grid [expr {round(0.432 * $dbu)}]

  set master [[lindex $macros 0 1] getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set count [llength $macros]
  set span [expr {$count * $width + ($count - 1) * $gap}]
  set center_x [expr {([$core xMin] + [$core xMax]) / 2}]
  set center_y [expr {([$core yMin] + [$core yMax]) / 2}]
  set x [expr {(($center_x - $span / 2) / $grid) * $grid}]
  set y [expr {(($center_y - $height / 2) / $grid) * $grid}]

  # Check that the row fits the core
  if {$x < [$core xMin] || $x + $span > [$core xMax]} {
    error "macro_row: a row of $count macros, [expr {$span / $dbu}] um, does not fit the core"
  }

  foreach entry $macros {
    set inst [lindex $entry 1]
    $inst setOrient R0
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    puts [format "macro_row: %s at %.3f %.3f" [lindex $entry 0] [expr {$x / double($dbu)}] \
      [expr {$y / double($dbu)}]]
    set x [expr {(($x + $width + $gap + $grid - 1) / $grid) * $grid}]
  }
}
