# ============================================================================
# macro_place.tcl
# Fixed macro rows for builds with abstracts
# ============================================================================

# The macros are packed in rows, tallest first, and the rows are centred in
# the core so that a channel for the port wiring stays on every side.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set row [lindex [$block getRows] 0]
set site_width [[$row getSite] getWidth]
set site_height [[$row getSite] getHeight]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_x [expr {round(2 * $halo_x * $dbu)}]
set gap_y [expr {round(2 * $halo_y * $dbu)}]

# Macros by height
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] && ![$inst isFixed] } {
    lappend macros [list $inst [[$inst getMaster] getHeight]]
  }
}
set macros [lsort -integer -decreasing -index 1 $macros]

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
    set y [expr {$y + $shelf_height + $gap_y}]
    set x 0
    set shelf_height 0
  }
  lappend spots [list $inst $x $y]
  set x [expr {$x + $width + $gap_x}]
  set used_width [expr {max($used_width, $x - $gap_x)}]
  set shelf_height [expr {max($shelf_height, $height)}]
}
set used_height [expr {$y + $shelf_height}]

# Centred and on the site grid
set origin_x [expr {[$core xMin] + ([$core dx] - $used_width) / 2}]
set origin_y [expr {[$core yMin] + ([$core dy] - $used_height) / 2}]
foreach spot $spots {
  lassign $spot inst x y
  set left [expr {$origin_x + $x}]
  set bottom [expr {$origin_y + $y}]
  set left [expr {[$core xMin] + ($left - [$core xMin]) / $site_width * $site_width}]
  set bottom [expr {[$core yMin] + ($bottom - [$core yMin]) / $site_height * $site_height}]
  $inst setOrient R0
  $inst setLocation $left $bottom
  $inst setPlacementStatus FIRM
  puts "Placed [$inst getName] at [expr {double($left) / $dbu}] [expr {double($bottom) / $dbu}]"
}
if { $used_height > [$core dy] } {
  utl::error FLW 9 "Macro rows are [expr {$used_height / $dbu}] um high, the core [expr {[$core dy] / $dbu}] um"
}
