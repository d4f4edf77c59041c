# Macro pin guard

# Keep vias off the pins of the register file macros
#
# The pins of fakeregfile_128x64 end 0.024 um short of its M4 supply rails, and
# its M4 obstruction leaves that gap open. The router lands V4 vias on the pins
# there, and their M4 enclosure breaks the spacing to the rails. An M5
# obstruction over the pin column leaves the pins to be reached along M4 from
# outside the macro.
set guard_masters {fakeregfile_128x64}
set guard_layer M5
set guard_outside 0.05
set guard_inside 0.15

set block [ord::get_db_block]
set tech_layer [[ord::get_db_tech] findLayer $guard_layer]
set outside [ord::microns_to_dbu $guard_outside]
set inside [ord::microns_to_dbu $guard_inside]
set guard_count 0

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ni $guard_masters} {
    continue
  }

  # Find the span of the signal pins
  set xmin {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {$xmin eq {}} {
      lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] xmin ymin xmax ymax
    } else {
      set xmin [expr {min($xmin, [$box xMin])}]
      set ymin [expr {min($ymin, [$box yMin])}]
      set xmax [expr {max($xmax, [$box xMax])}]
      set ymax [expr {max($ymax, [$box yMax])}]
    }
  }
  if {$xmin eq {}} {
    continue
  }

  # Cover the pin column, reaching into the macro on the side away from the edge
  set macro_box [$inst getBBox]
  if {$xmin - [$macro_box xMin] < [$macro_box xMax] - $xmax} {
    set left [expr {$xmin - $outside}]
    set right [expr {$xmax + $inside}]
  } else {
    set left [expr {$xmin - $inside}]
    set right [expr {$xmax + $outside}]
  }
  odb::dbObstruction_create $block $tech_layer $left $ymin $right $ymax
  incr guard_count
}
puts "guard: $guard_layer obstructions over the pins of $guard_count macros"
