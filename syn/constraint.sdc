# =============================================================================
# constraint.sdc : core clock and port timing
# =============================================================================

set clk_period      1739
set in_delay_max    [expr {0.30 * $clk_period}]
set in_delay_min    [expr {0.05 * $clk_period}]
set out_delay_max   [expr {0.30 * $clk_period}]
set out_delay_min   [expr {0.05 * $clk_period}]

# ============================================================================
# Clock
# ============================================================================

create_clock -name clk -period $clk_period [get_ports clk]

# ============================================================================
# Ports
# ============================================================================

set_input_delay  -clock clk -max $in_delay_max  [all_inputs -no_clocks]
set_input_delay  -clock clk -min $in_delay_min  [all_inputs -no_clocks]
set_output_delay -clock clk -max $out_delay_max [all_outputs]
set_output_delay -clock clk -min $out_delay_min [all_outputs]

# Resets are asynchronous and reach logic only through two-flop
# synchronizers (sdr_rst_ctrl in a build, the parent in a unit), so no path
# from them is timed. A unit run has rst_n, a build rst_core_n and rst_host_n.
set reset_ports [get_ports -quiet {rst_core_n rst_host_n rst_n}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
