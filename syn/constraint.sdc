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

# Port delays are taken from the clock as it reaches the registers of the
# block, because the registers on the other side of each port sit on the same
# balanced tree. Against the ideal edge an input would have to be held for the
# whole insertion delay of the tree (about 300 ps at the slow corner in a unit
# layout) and an output would gain it. Before the clock tree is built the
# reference pin has no latency, so synthesis timing is unchanged.
set clock_pins [lsort [lmap pin [all_registers -clock_pins] {get_full_name $pin}]]
set ref_pin    [get_pins [lindex $clock_pins 0]]

set_input_delay  -clock clk -max $in_delay_max  -reference_pin $ref_pin [all_inputs -no_clocks]
set_input_delay  -clock clk -min $in_delay_min  -reference_pin $ref_pin [all_inputs -no_clocks]
set_output_delay -clock clk -max $out_delay_max -reference_pin $ref_pin [all_outputs]
set_output_delay -clock clk -min $out_delay_min -reference_pin $ref_pin [all_outputs]

# Resets are asynchronous and reach logic only through two-flop
# synchronizers (sdr_rst_ctrl in a build, the parent in a unit), so no path
# from them is timed. A unit run has rst_n, a build rst_core_n and rst_host_n.
set reset_ports [get_ports -quiet {rst_core_n rst_host_n rst_n}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
