# ============================================================================
# layout_timing.tcl
# Cells, corner slack and unrouted nets of a layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(SCN_STAGE)] ? $::env(SCN_STAGE) : "6_final"}]
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]

# Extracted parasitics of the finish step, else placement estimates
set spef $::env(RESULTS_DIR)/$stage.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "scn_parasitics      spef"
} else {
  estimate_parasitics -placement
  puts "scn_parasitics      placement"
}

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts [format "scn_setup_slack     %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts [format "scn_hold_slack      %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# ----------------------------------------------------------------------------
# Cells
# ----------------------------------------------------------------------------
# Fill, tap and other physical-only cells are left out of the count
set physical_only [find_physical_only_masters]
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] ni $physical_only} {
    incr cells
  }
}
puts "scn_cells           $cells"

# ----------------------------------------------------------------------------
# Unrouted nets
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "scn_unrouted_nets   $unrouted"

report_checks -path_delay max -corner WC -digits 1
report_checks -path_delay min -corner BC -digits 1
