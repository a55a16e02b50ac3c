# ============================================================================
# macro_place.tcl
# Fixed macro rows for builds with abstracts
# ============================================================================

# The macros are packed in rows, tallest first, and the rows are centred in
# the core so that a channel for the port wiring stays on every side. Every
# macro sits on the site grid and on the routing tracks of its signal pin
# layers. An abstract has its pins on its own tracks, and off the tracks of
# the parent the router found no access point for them (DRT-0073).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set row [lindex [$block getRows] 0]
set site_width [[$row getSite] getWidth]
set site_height [[$row getSite] getHeight]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_x [expr {round(2 * $halo_x * $dbu)}]
set gap_y [expr {round(2 * $halo_y * $dbu)}]

proc gcd {a b} {
  while {$b != 0} {
    lassign [list $b [expr {$a % $b}]] a b
  }
  return $a
}
proc lcm {a b} {
  return [expr {$a / [gcd $a $b] * $b}]
}

# Next macro position on the step grid. It is rounded down, so that the
# halos of neighbours overlap a little. Rounded up, they left slivers of
# rail between them that the grid could not connect (PDN-0179).
proc advance {position size gap step} {
  set next [expr {($position + $size + $gap) / $step * $step}]
  if { $next <= $position + $size } {
    set next [expr {($position + $size + $gap + $step - 1) / $step * $step}]
  }
  return $next
}

# Macros by height
set macros {}
set pitch_x 1
set pitch_y 1
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] && ![$inst isFixed] } {
    lappend macros [list $inst [$master getHeight]]
    foreach mterm [$master getMTerms] {
      if { [$mterm getSigType] in {POWER GROUND} } {
        continue
      }
      foreach mpin [$mterm getMPins] {
        foreach box [$mpin getGeometry] {
          set layer [$box getTechLayer]
          if { $layer eq "NULL" || [$layer getRoutingLevel] == 0 } {
            continue
          }
          if { [$layer getDirection] eq "VERTICAL" } {
            set pitch_x [lcm $pitch_x [$layer getPitchX]]
          } else {
            set pitch_y [lcm $pitch_y [$layer getPitchY]]
          }
        }
      }
    }
  }
}
set macros [lsort -integer -decreasing -index 1 $macros]
set step_x [lcm $site_width $pitch_x]
set step_y [lcm $site_height $pitch_y]

# Rows of macros
set row_width [expr {[$core dx] - 2 * $gap_x}]
set x 0
set y 0
set shelf_height 0
set used_width 0
set spots {}
foreach entry $macros {
  set inst [lindex $entry 0]
  set width [[$inst getMaster] getWidth]
  set height [[$inst getMaster] getHeight]
  if { $x > 0 && $x + $width > $row_width } {
    set y [advance $y $shelf_height $gap_y $step_y]
    set x 0
    set shelf_height 0
  }
  lappend spots [list $inst $x $y]
  set used_width [expr {max($used_width, $x + $width)}]
  set x [advance $x $width $gap_x $step_x]
  set shelf_height [expr {max($shelf_height, $height)}]
}
set used_height [expr {$y + $shelf_height}]

# Centred, with the first macro on the site grid and on the tracks
set origin_x [expr {[$core xMin] + ([$core dx] - $used_width) / 2}]
set origin_y [expr {[$core yMin] + ([$core dy] - $used_height) / 2}]
set origin_x [expr {[$core xMin] + ($origin_x - [$core xMin]) / $site_width * $site_width}]
set origin_y [expr {[$core yMin] + ($origin_y - [$core yMin]) / $site_height * $site_height}]
for {set tries 0} {$origin_x % $pitch_x != 0 && $tries < $pitch_x} {incr tries} {
  incr origin_x $site_width
}
for {set tries 0} {$origin_y % $pitch_y != 0 && $tries < $pitch_y} {incr tries} {
  incr origin_y $site_height
}
if { $origin_x % $pitch_x != 0 || $origin_y % $pitch_y != 0 } {
  utl::error FLW 12 "No site of the core lies on the pin tracks of the macros"
}
foreach spot $spots {
  lassign $spot inst x y
  set left [expr {$origin_x + $x}]
  set bottom [expr {$origin_y + $y}]
  $inst setOrient R0
  $inst setLocation $left $bottom
  $inst setPlacementStatus FIRM
  puts "Placed [$inst getName] at [expr {double($left) / $dbu}] [expr {double($bottom) / $dbu}]"
}
if { $used_height > [$core dy] } {
  utl::error FLW 9 "Macro rows are [expr {$used_height / $dbu}] um high, the core [expr {[$core dy] / $dbu}] um"
}
