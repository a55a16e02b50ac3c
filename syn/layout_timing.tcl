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

# ----------------------------------------------------------------------------
# Supply connections
# ----------------------------------------------------------------------------
# check_power_grid stops with PSM-0069 on an open grid and leaves one marker
# per unconnected instance and per floating grid shape in the PSM category of
# the block. Only fixed instances, the macros and abstracts, are checked as
# terminals, because the check of every cell of the placed scn_dma (27,442)
# took 13 minutes and over 6.6 GB. Standard cells sit on the followpin rails,
# and every rail shape must connect.
set block [ord::get_db_block]
foreach net {VDD VSS} {
  set old [$block findMarkerCategory PSM]
  if {$old ne "NULL"} {
    odb::dbMarkerCategory_destroy $old
  }
  set failed [catch {check_power_grid -net $net -floorplanning} message]
  if {$failed && ![string match *PSM-0069* $message]} {
    puts "scn_power_grid_error $net $message"
    continue
  }
  set counts {}
  foreach kind {"Unconnected instance" "Unconnected shape"} {
    set count 0
    set category [$block findMarkerCategory PSM]
    if {$category ne "NULL"} {
      set category [$category findMarkerCategory $net]
    }
    if {$category ne "NULL"} {
      set category [$category findMarkerCategory $kind]
    }
    if {$category ne "NULL"} {
      set count [$category getMarkerCount]
    }
    lappend counts $count
  }
  if {$failed && [lindex $counts 0] + [lindex $counts 1] == 0} {
    puts "scn_power_grid_error $net failed without a marker"
    continue
  }
  puts [format "scn_power_grid      %s %d" $net [lindex $counts 0]]
  puts [format "scn_power_shapes    %s %d" $net [lindex $counts 1]]
}

report_checks -path_delay max -corner WC -digits 1
report_checks -path_delay min -corner BC -digits 1
