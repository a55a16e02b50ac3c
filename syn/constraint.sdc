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
# Both ports face flops of the surrounding SoC on the same clock, so each
# side is given 30% of the period at most and 5% at least.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]

set_input_delay  -clock $clk_name -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay  -clock $clk_name -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock $clk_name -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock $clk_name -min [expr {0.05 * $clk_period}] [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# rst_n asserts asynchronously and its release passes scn_rst_sync, so the
# path from the port is not timed. The synchronized reset is timed normally.
set_false_path -from [get_ports rst_n]
