# Sign-off check of a routed unit, run in the flow's environment

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_dir $::env(STA_REPORT_DIR)
set summary [open $report_dir/summary.txt w]
set failed 0
puts $summary "top $::env(DESIGN_NAME)"

# Routing
set routed [design_is_routed]
puts $summary "routed $routed"
if {!$routed} {
  set failed 1
}

set drc_errors 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set file [open $drc_report]
  foreach line [split [read $file] "\n"] {
    if {[string match "*violation type*" $line]} {
      incr drc_errors
    }
  }
  close $file
}
puts $summary "drc_errors $drc_errors"
if {$drc_errors > 0} {
  set failed 1
}

# Timing at every corner
foreach corner $::env(CORNERS) {
  set scene [get_scenes $corner]
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -scenes $scene -group_path_count 10 \
      -fields {fanout slew capacitance} -digits 1 > $report_dir/${corner}_${check}.rpt
    set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 \
      -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $summary "${corner}_${check}_slack_ps none"
      set failed 1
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
}

close $summary
exit $failed
