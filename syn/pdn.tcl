# ============================================================================
# pdn.tcl
# Power grid of builds that take abstracts
# ============================================================================

# The platform grid (grid_strategy-M1-M2-M5-M6.tcl) with straps above M6 that
# reach the supply pins of the abstracts. An abstract obstructs every layer
# that its own grid occupies and carries its supply pins on the top one (M6
# for a build without abstracts). The core grid here adds one strap layer
# above the highest such pin layer, each abstract connects its pins to the
# strap layer above them, and the supply pins of this build are put on the
# top strap layer, so that a parent of this build can reach them one layer
# higher in turn.

# Global connections
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
set tech [[ord::get_db] getTech]
set grid_top [[$tech findLayer M6] getRoutingLevel]
set ram_masters {}
set abstract_masters {}
foreach inst [find_macros] {
  set master [$inst getMaster]
  if { [string match fakeram* [$master getName]] } {
    if { [lsearch -exact $ram_masters [$master getName]] < 0 } {
      lappend ram_masters [$master getName]
    }
    continue
  }
  if { [dict exists $abstract_masters [$master getName]] } {
    continue
  }

  # Top supply pin layer of the abstract
  set pin_level 0
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] ni {POWER GROUND} } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_level [expr {max($pin_level, [[$box getTechLayer] getRoutingLevel])}]
      }
    }
  }
  if { $pin_level == 0 } {
    utl::error FLW 10 "Abstract [$master getName] has no supply pins"
  }
  dict set abstract_masters [$master getName] $pin_level
  set grid_top [expr {max($grid_top, $pin_level + 1)}]
}
if { $grid_top > [[$tech findLayer M9] getRoutingLevel] } {
  utl::error FLW 11 "No strap layer up to M9 lies above the supply pins of the abstracts"
}
set top_layer [[$tech findRoutingLayer $grid_top] getName]

# ----------------------------------------------------------------------------
# Standard cell grid
# ----------------------------------------------------------------------------
define_pdn_grid -name {top} -voltage_domains {CORE} -pins $top_layer
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# Straps above M6. M7 is the top signal layer of the flow, so its straps
# come in pairs only every 10.8 um and take about 7% of its tracks. M8 and
# M9 carry no signals.
set strap_width   [dict create M7 0.288 M8 0.32 M9 0.32]
set strap_spacing [dict create M7 0.096 M8 0.08 M9 0.08]
set level_below [[$tech findLayer M6] getRoutingLevel]
for {set level [expr {$level_below + 1}]} {$level <= $grid_top} {incr level} {
  set layer [[$tech findRoutingLayer $level] getName]
  set below [[$tech findRoutingLayer [expr {$level - 1}]] getName]
  add_pdn_stripe -grid {top} -layer $layer -width [dict get $strap_width $layer] \
    -spacing [dict get $strap_spacing $layer] -pitch {10.8} -offset {2.7} -snap_to_grid
  add_pdn_connect -grid {top} -layers [list $below $layer]
}

# ----------------------------------------------------------------------------
# Macro grids
# ----------------------------------------------------------------------------
# RAM macros take their M4 pins up to the M5 straps, which cross them
if { [llength $ram_masters] > 0 } {
  define_pdn_grid -name {ram_grid_r0} -voltage_domains {CORE} -macro -cells $ram_masters \
    -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {ram_grid_r0} -layers {M4 M5}
  define_pdn_grid -name {ram_grid_r90} -voltage_domains {CORE} -macro -cells $ram_masters \
    -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {ram_grid_r90} -layers {M4 M5}
}

# Abstracts take their supply pins up to the straps of the next layer
dict for {master pin_level} $abstract_masters {
  set pin_layer [[$tech findRoutingLayer $pin_level] getName]
  set strap_layer [[$tech findRoutingLayer [expr {$pin_level + 1}]] getName]
  define_pdn_grid -name "abstract_grid_$master" -voltage_domains {CORE} -macro -cells $master \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid "abstract_grid_$master" -layers [list $pin_layer $strap_layer]
}
