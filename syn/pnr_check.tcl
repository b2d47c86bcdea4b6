# =============================================================================
# pnr_check.tcl : sign-off figures of a finished layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Parasitics come from the OpenRCX extraction that the finish stage writes.
# Without it the figures would be estimates, so the check stops instead.
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "summary error no parasitics $spef"
  exit 1
}
read_spef $spef
puts "summary parasitics $spef"

set_propagated_clock [all_clocks]

report_checks -corner WC -path_delay max -group_path_count 5 \
  -endpoint_path_count 1 -fields {fanout} -digits 1
report_checks -corner BC -path_delay min -group_path_count 5 \
  -endpoint_path_count 1 -digits 1

# ============================================================================
# Slack by corner
# ============================================================================

# Figures are unclipped, so a positive worst slack is printed as it is.
proc violators {corner min_max} {
  set count 0
  foreach path_end [find_timing_paths -corner $corner -path_delay $min_max \
                      -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1] {
    if {[get_property $path_end slack] < 0} {
      incr count
    }
  }
  return $count
}

foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    puts [format "summary %s wns %s %.1f" $check $corner \
      [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]]
    puts [format "summary %s tns %s %.1f" $check $corner \
      [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]]
    puts [format "summary %s violators %s %d" $check $corner [violators $corner $min_max]]
  }
}

# ============================================================================
# Routing
# ============================================================================

# A signal net with two or more pins and no wire was left unrouted.
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts "summary unrouted nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts "summary unrouted net $name"
}

# ============================================================================
# Constraint coverage
# ============================================================================

proc timing_errors {args} {
  set flags [dict create no_input_delay 0 no_output_delay 0 multiple_clock 0 \
    no_clock 0 unconstrained_endpoints 0 loops 0 generated_clocks 0]
  foreach flag $args {
    dict set flags $flag 1
  }
  set objects {}
  foreach error [sta::check_timing_cmd {*}[dict values $flags]] {
    puts "check_timing: [lindex $error 0]"
    lappend objects {*}[lrange $error 1 end]
  }
  return $objects
}

foreach {tag flag} {
  "unconstrained endpoints" unconstrained_endpoints
  "unclocked registers"     no_clock
  "inputs without delay"    no_input_delay
  "outputs without delay"   no_output_delay
} {
  set objects [timing_errors $flag]
  puts "summary $tag [llength $objects]"
  foreach object [lrange $objects 0 19] {
    puts "summary $tag name $object"
  }
}

# Each port needs its own minimum and maximum delay. The final SDC is read
# in a safe interpreter that records the port delay commands and ignores the
# rest, because STA gives no query for the delays of one port.
set port_delays [dict create]

proc record_delay {direction args} {
  global port_delays
  set sides {}
  set value_next 0
  foreach arg [lrange $args 0 end-1] {
    if {$value_next} {
      set value_next 0
    } elseif {$arg in {-clock -reference_pin}} {
      set value_next 1
    } elseif {$arg in {-min -max}} {
      lappend sides [string range $arg 1 end]
    }
  }
  if {$sides eq {}} {
    set sides {min max}
  }
  foreach port [lindex $args end] {
    foreach side $sides {
      dict set port_delays $direction $port $side 1
    }
  }
}

set reader [interp create -safe]
$reader eval {
  proc unknown {args} {}
  proc get_ports {args} {lindex $args end}
}
$reader alias set_input_delay record_delay input
$reader alias set_output_delay record_delay output
set sdc_file [open $::env(RESULTS_DIR)/6_final.sdc]
$reader eval [read $sdc_file]
close $sdc_file
interp delete $reader

set missing {}
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    foreach side {min max} {
      if {![dict exists $port_delays $direction $name $side]} {
        lappend missing "$name $side"
      }
    }
  }
}
puts "summary port delays missing [llength $missing]"
foreach entry [lrange $missing 0 19] {
  puts "summary port delay missing $entry"
}

puts "summary check complete"
