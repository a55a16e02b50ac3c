# ============================================================================
# pdn.tcl
# Power grid of builds that take abstracts
# ============================================================================

# The platform grid (grid_strategy-M1-M2-M5-M6.tcl) with its macro grids
# limited to the RAM macros. An abstract carries its own grid up to M6, and
# the platform's default macro grid, which connects M4 to M5, finds no shape
# over it and fails the step (PDN-0233). The core grid is therefore cut
# around each abstract, and the abstract's supply pins are joined to the
# supply nets only logically.

# Global connections
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard cell grid
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# RAM macro grids
set ram_masters {}
foreach inst [find_macros] {
  set master [[$inst getMaster] getName]
  if { [string match fakeram* $master] && [lsearch -exact $ram_masters $master] < 0 } {
    lappend ram_masters $master
  }
}
if { [llength $ram_masters] > 0 } {
  define_pdn_grid -name {ram_grid_r0} -voltage_domains {CORE} -macro -cells $ram_masters \
    -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {ram_grid_r0} -layers {M4 M5}
  define_pdn_grid -name {ram_grid_r90} -voltage_domains {CORE} -macro -cells $ram_masters \
    -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {ram_grid_r90} -layers {M4 M5}
}
