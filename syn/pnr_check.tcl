# Sign-off check of a routed unit, run in the flow's environment

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_dir $::env(STA_REPORT_DIR)
set summary [open $report_dir/summary.txt w]
set failed 0
puts $summary "top $::env(DESIGN_NAME)"

proc fail {message} {
  global summary failed
  puts $summary "error $message"
  set failed 1
}

# Routing
set routed [design_is_routed]
puts $summary "routed [expr {$routed ? "yes" : "no"}]"
if {!$routed} {
  fail "unrouted nets"
}

# The router's own count after its last iteration, from the flow's metrics
set route_metrics $::env(LOG_DIR)/5_2_route.json
set drc_errors ""
if {[file exists $route_metrics]} {
  set file [open $route_metrics]
  regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} [read $file] -> drc_errors
  close $file
}
if {$drc_errors eq ""} {
  puts $summary "drc_errors none"
  fail "no DRC count in $route_metrics"
} else {
  puts $summary "drc_errors $drc_errors"
  if {$drc_errors > 0} {
    set failed 1
  }
}

# Size, without fill and tap cells
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area_um2 %.0f" $area]

# Timing and power at every corner. Power is vectorless, with the tool's
# default activity on inputs and registers.
foreach corner $::env(CORNERS) {
  set scene [get_scenes $corner]
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -scenes $scene -group_path_count 10 \
      -fields {fanout slew capacitance} -digits 1 > $report_dir/${corner}_${check}.rpt
    set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 \
      -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $summary "${corner}_${check}_slack_ps none"
      fail "no $check path at $corner"
      continue
    }
    set path_end [lindex $paths 0]
    set slack [get_property $path_end slack]
    puts $summary [format "%s_%s_slack_ps %.0f" $corner $check $slack]
    puts $summary [format "%s_%s_path %s -> %s" $corner $check \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
    if {$slack < 0} {
      set failed 1
    }
  }

  report_power -corner $corner > $report_dir/${corner}_power.rpt
  set power [lindex [sta::design_power $scene] 3]
  if {![string is double -strict $power]} {
    puts $summary "${corner}_power_mw none"
    fail "no power at $corner"
  } else {
    puts $summary [format "%s_power_mw %.2f" $corner [expr {$power * 1e3}]]
  }
}

close $summary
exit $failed
