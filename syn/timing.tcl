# ============================================================================
# timing.tcl
# Setup and hold report of a synthesized netlist
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are still unbuffered here, so the asynchronous set and reset pins
# are left out and only data pins and outputs are timed. The reset input of
# an abstract (rst_n) is left out as well. Its Liberty model gives it a
# setup arc through the abstract's own unbuffered reset tree, 3,955 ps for
# scn_cmd_decode at two contexts.
set register_ends {}
foreach pin [all_registers -data_pins] {
  if {![regexp {/(SETN|RESETN|rst_n)$} [get_full_name $pin]]} {
    lappend register_ends $pin
  }
}
set endpoints [concat $register_ends [all_outputs]]

# The reset synchronizer of the top drives its whole reset tree through one
# unbuffered net here, whose slew would reach every path that the reset
# gates, so the synchronizer is not timed in this report.
set reset_sync [get_cells -quiet u_rst_sync*]
if {[llength $reset_sync] > 0} {
  set_disable_timing $reset_sync
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
set cell_count [llength [get_cells -hierarchical *]]
puts "scn_cells           $cell_count"
puts "scn_flops           [llength [all_registers]]"
puts "scn_macros          [llength [get_cells -hierarchical -filter "ref_name =~ fakeram*"]]"
foreach {delay label} {max "worst slack max" min "worst slack min"} {
  set path [lindex [find_timing_paths -path_delay $delay -to $endpoints -group_path_count 1 -sort_by_slack] 0]
  puts "$label [format %.1f [get_property $path slack]]"
}

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------
report_checks -path_delay max -corner WC -to $endpoints -group_path_count 5 \
  -unique_paths_to_endpoint -fields {fanout slew cap} -digits 1
report_checks -path_delay max -corner WC -from [all_registers -clock_pins] \
  -to $register_ends -fields {fanout} -digits 1
report_checks -path_delay min -corner BC -to $endpoints -digits 1

# ----------------------------------------------------------------------------
# Twenty worst endpoints
# ----------------------------------------------------------------------------
puts "scn_worst_paths_begin"
report_checks -path_delay max -corner WC -to $endpoints -group_path_count 20 \
  -endpoint_path_count 1 -format end -digits 1
report_checks -path_delay max -corner WC -to $endpoints -group_path_count 20 \
  -endpoint_path_count 1 -format short -digits 1
puts "scn_worst_paths_end"

# ----------------------------------------------------------------------------
# Worst path into each unit of the top
# ----------------------------------------------------------------------------
if {[llength $reset_sync] > 0} {
  set unit_ends [dict create]
  foreach pin $register_ends {
    dict lappend unit_ends [lindex [split [get_full_name $pin] /] 0] $pin
  }
  dict for {unit pins} $unit_ends {
    set path [lindex [find_timing_paths -path_delay max -to $pins -group_path_count 1 -sort_by_slack] 0]
    if {$path eq ""} {
      continue
    }
    puts [format "scn_unit %-20s %10.1f  from %s" $unit [get_property $path slack] \
      [get_full_name [get_property $path startpoint]]]
  }
}
