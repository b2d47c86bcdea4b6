# =============================================================================
# timing.tcl : pre-placement setup and hold report
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Reset nets are still unbuffered before placement, so recovery and removal
# checks wait for the placed design and only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

report_checks -corner WC -path_delay max -group_path_count 20 \
  -endpoint_path_count 1 -fields {fanout} -digits 1
report_checks -corner BC -path_delay min -group_path_count 5 \
  -endpoint_path_count 1 -digits 1
report_tns -digits 1
report_wns -digits 1

# ============================================================================
# Slow corner summary
# ============================================================================

# report_wns and report_tns cover every corner and clip at zero, so the
# summary read by scripts/syn_report takes the slow corner alone, unclipped.
set slow_corner [sta::find_scene WC]
puts [format "summary wns %.1f" \
  [sta::time_sta_ui [sta::worst_slack_scene $slow_corner max]]]
puts [format "summary tns %.1f" \
  [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $slow_corner max]]]

set worst_paths [find_timing_paths -corner WC -path_delay max \
  -group_path_count 3 -endpoint_path_count 1 -sort_by_slack]
foreach path_end [lrange $worst_paths 0 2] {
  puts [format "summary path %s %s %.1f" \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] \
    [get_property $path_end slack]]
}
