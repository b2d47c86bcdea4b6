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

proc slow_summary {tag corner} {
  puts [format "summary %s wns %.1f" $tag \
    [sta::time_sta_ui [sta::worst_slack_scene $corner max]]]
  puts [format "summary %s tns %.1f" $tag \
    [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $corner max]]]
}

proc path_line {tag path_end} {
  puts [format "summary %s path %s %s %.1f" $tag \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] \
    [get_property $path_end slack]]
}

slow_summary all $slow_corner
set worst_paths [find_timing_paths -corner WC -path_delay max \
  -group_path_count 3 -endpoint_path_count 1 -sort_by_slack]
foreach path_end [lrange $worst_paths 0 2] {
  path_line all $path_end
}

# ============================================================================
# Reset distribution
# ============================================================================

# Flops whose outputs reach asynchronous reset or set pins through logic
# only: the flops of sdr_rst_ctrl and of every reset synchronizer. The nets
# are followed back from the asynchronous pins, and a tie cell or a port
# ends the search.
proc reset_flops {} {
  set nets [dict create]
  foreach net [get_nets -quiet -of_objects [all_registers -async_pins]] {
    dict set nets [get_full_name $net] $net
  }
  set pending [dict values $nets]
  set seen [dict create]
  set flops {}
  while {[llength $pending] > 0} {
    set net [lindex $pending end]
    set pending [lrange $pending 0 end-1]
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      set cell [get_cells -of_objects $driver]
      set name [get_full_name $cell]
      if {[dict exists $seen $name]} {
        continue
      }
      dict set seen $name 1
      if {[llength [get_pins -quiet -of_objects $cell -filter "is_register_clock"]] > 0} {
        lappend flops $cell
        continue
      }
      foreach input [get_pins -quiet -of_objects $cell -filter "direction == input"] {
        set input_net [get_nets -quiet -of_objects $input]
        if {$input_net ne "" && ![dict exists $nets [get_full_name $input_net]]} {
          dict set nets [get_full_name $input_net] $input_net
          lappend pending $input_net
        }
      }
    }
  }
  return $flops
}

set reset_sources [reset_flops]
puts "summary reset flops [llength $reset_sources]"
foreach cell $reset_sources {
  puts "summary reset flop [get_full_name $cell]"
}

# Data pins that the reset distribution reaches, for example a flop without
# reset written in a process with an asynchronous reset, which holds its
# value through the reset and so takes the reset into its enable.
if {[llength $reset_sources] > 0} {
  set reset_paths [find_timing_paths -corner WC -path_delay max \
    -from $reset_sources -group_path_count 100000 -endpoint_path_count 1 \
    -sort_by_slack]
  puts "summary reset endpoints [llength $reset_paths]"
  foreach path_end [lrange $reset_paths 0 4] {
    path_line reset $path_end
  }
}

# ============================================================================
# Setup by unit, reset distribution excluded
# ============================================================================

# Paths from the reset distribution are cut from here on, for this report
# only and not in the constraints. Before placement the reset net drives
# every flop of the build unbuffered, so a path through it gives a delay
# that clock tree and reset tree synthesis replace, and it hides the data
# paths. The figures above still include them.
puts "Reset distribution excluded below: paths that start at the\
  [llength $reset_sources] flops listed as reset flops are not timed,\
  because their nets are unbuffered before placement."
if {[llength $reset_sources] > 0} {
  set_false_path -from $reset_sources
}

slow_summary data $slow_corner
report_checks -corner WC -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -fields {fanout} -digits 1

# A unit is an instance below the top, past a thin wrapper (sdr_switch_zone
# around sdr_switch). Cells of the top itself, flattened small modules
# included, are its local logic. RAM macros have no flop in their Liberty
# views, so they are added to the registers by hand.
set endpoint_cells [concat [all_registers -cells] [get_cells -quiet * -filter "is_memory"]]
set names [lmap cell $endpoint_cells {get_full_name $cell}]
set prefix ""
while {1} {
  set heads [dict create]
  foreach name $names {
    set rest [string range $name [string length $prefix] end]
    set slash [string first / $rest]
    dict set heads [expr {$slash < 0 ? "" : [string range $rest 0 [expr {$slash - 1}]]}] 1
  }
  set head [lindex [dict keys $heads] 0]
  if {[dict size $heads] != 1 || $head eq ""} {
    break
  }
  append prefix $head /
}

set units [dict create]
foreach cell $endpoint_cells name $names {
  set rest [string range $name [string length $prefix] end]
  set slash [string first / $rest]
  set unit [expr {$slash < 0 ? "(local)" : [string range $rest 0 [expr {$slash - 1}]]}]
  dict lappend units $unit $cell
}

foreach unit [lsort [dict keys $units]] {
  set unit_paths [find_timing_paths -corner WC -path_delay max \
    -to [dict get $units $unit] -group_path_count 3 -endpoint_path_count 1 \
    -sort_by_slack]
  if {[llength $unit_paths] == 0} {
    puts "summary unit $unit untimed"
    continue
  }
  puts [format "summary unit %s wns %.1f" $unit \
    [get_property [lindex $unit_paths 0] slack]]
  foreach path_end $unit_paths {
    path_line "unit $unit" $path_end
  }
}

set port_paths [find_timing_paths -corner WC -path_delay max -to [all_outputs] \
  -group_path_count 1 -endpoint_path_count 1]
foreach path_end $port_paths {
  puts [format "summary unit (outputs) wns %.1f" [get_property $path_end slack]]
  path_line "unit (outputs)" $path_end
}
