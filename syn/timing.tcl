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
