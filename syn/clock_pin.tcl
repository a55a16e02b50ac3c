# ============================================================================
# clock_pin.tcl
# Clock pin placed apart from the signal pins
# ============================================================================

# The signal pins are kept six tracks away from the clock pin on each
# side. With signal pins on the tracks beside clk, both layouts of
# scn_ctx_sched kept M5 spacing violations between them after detailed
# routing.
set scn_clock_tracks 6

set scn_block [ord::get_db_block]
set scn_layer [[ord::get_db_tech] findLayer $::env(IO_PLACER_V)]
set scn_grid [$scn_block findTrackGrid $scn_layer]
set scn_die [$scn_block getDieArea]
set scn_dbu [$scn_block getDbUnitsPerMicron]

# Track nearest the middle of the edge
set scn_middle [expr {([$scn_die xMin] + [$scn_die xMax]) / 2}]
set scn_tracks [$scn_grid getGridX]
set scn_track_x [lindex $scn_tracks 0]
foreach x $scn_tracks {
  if {abs($x - $scn_middle) < abs($scn_track_x - $scn_middle)} {
    set scn_track_x $x
  }
}
set scn_pitch [expr {[lindex $scn_tracks 1] - [lindex $scn_tracks 0]}]

# Clock pin, at the minimum width and at the length that meets the
# minimum area of the layer, as place_pins sizes the signal pins
set scn_width_dbu [$scn_layer getWidth]
set scn_length_dbu [expr {int(ceil([$scn_layer getArea] * $scn_dbu * $scn_dbu / $scn_width_dbu))}]
set scn_length_dbu [expr {$scn_length_dbu + $scn_length_dbu % 2}]
set scn_width [expr {double($scn_width_dbu) / $scn_dbu}]
set scn_length [expr {double($scn_length_dbu) / $scn_dbu}]
set scn_clock_x [expr {double($scn_track_x) / $scn_dbu}]
set scn_edge_y [expr {double([$scn_die yMin]) / $scn_dbu}]
place_pin -pin_name clk \
  -layer $::env(IO_PLACER_V) \
  -location [list $scn_clock_x $scn_edge_y] \
  -pin_size [list $scn_width $scn_length] \
  -force_to_die_boundary

# Signal pins kept off the neighbouring tracks
set scn_keep [expr {double($scn_clock_tracks * $scn_pitch) / $scn_dbu}]
set scn_exclude [format "bottom:%.3f-%.3f" \
  [expr {$scn_clock_x - $scn_keep}] [expr {$scn_clock_x + $scn_keep}]]
set ::env(PLACE_PINS_ARGS) \
  "[env_var_or_empty PLACE_PINS_ARGS] -exclude $scn_exclude"
puts "clock_pin.tcl: clk at x $scn_clock_x um, signal pins excluded from $scn_exclude"
