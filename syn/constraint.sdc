# ============================================================================
# constraint.sdc
# Clock and port delays for every Scioto-NPU build
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_name   clk
set clk_period 2500
create_clock -name $clk_name -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks $clk_name]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Port budgets of the microarchitecture document, section 4.1. Every port
# faces flops on the same clock, so the outside of each port path takes 30%
# of the period at most and 5% at least.
set port_max [expr {0.30 * $clk_period}]
set port_min [expr {0.05 * $clk_period}]
set inputs   [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

# A unit is laid out alone, but in the top its ports face flops on the same
# clock tree. Its port delays therefore refer to the clock at the clock pin
# of one of its own flops, so that after clock tree synthesis the outside
# flops see the unit's insertion delay instead of an ideal edge at the clock
# port. Under the ideal clock of synthesis and placement that pin has no
# latency, and the delays are the plain budgets.
set reference {}
if {$::env(DESIGN_NAME) ne "scn_npu_top"} {
  set flops [get_cells -filter "ref_name =~ DFF*"]
  if {[llength $flops] > 0} {
    set reference [list -reference_pin [get_pins "[get_full_name [lindex $flops 0]]/CLK"]]
  }
}

set_input_delay  -clock $clk_name -max $port_max {*}$reference $inputs
set_input_delay  -clock $clk_name -min $port_min {*}$reference $inputs
set_output_delay -clock $clk_name -max $port_max {*}$reference [all_outputs]
set_output_delay -clock $clk_name -min $port_min {*}$reference [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# Only the top's rst_n is asynchronous. It asserts without the clock and its
# release passes scn_rst_sync, whose output is timed like any other net. A
# unit's rst_n comes from that synchronizer, so its recovery and removal
# checks stay timed.
if {$::env(DESIGN_NAME) eq "scn_npu_top"} {
  set_false_path -from [get_ports rst_n]
}
