# Slow-corner timing of a synthesized netlist, run in the flow's environment

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

# The reset net is unbuffered until placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

# Path groups by where a path starts and ends. The port budgets are guesses
# until the slice is timed whole, so reg2reg is the number to trust.
set inputs [all_inputs -no_clocks]
set macros [get_cells -quiet -filter "ref_name =~ fake*" *]
set macro_names {}
foreach macro $macros {
  lappend macro_names [get_full_name $macro]
}
set flops {}
foreach register [all_registers -edge_triggered] {
  if {[get_full_name $register] ni $macro_names} {
    lappend flops $register
  }
}
group_path -name in2out -from $inputs -to [all_outputs]
group_path -name in2reg -from $inputs -to $flops
group_path -name reg2out -from $flops -to [all_outputs]
group_path -name reg2reg -from $flops -to $flops
set groups {reg2reg in2reg reg2out in2out}
if {[llength $macros] > 0} {
  group_path -name to_mem -to $macros
  group_path -name from_mem -from $macros
  lappend groups to_mem from_mem
}

set report_dir $::env(STA_REPORT_DIR)

# Constraint checks
check_setup -verbose -no_input_delay -no_output_delay -multiple_clock -no_clock \
  -loops -generated_clocks > $report_dir/check_setup.rpt

# Detailed paths
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout slew capacitance} -digits 1 > $report_dir/setup_paths.rpt
report_checks -path_delay max -group_path_count 100 -endpoint_path_count 1 \
  -format end > $report_dir/setup_ends.rpt

# Worst slack through each port, by bus. A path from one unit into another
# has at least the sum of the slacks listed for its two ends, less 1,043 ps
# (the period minus both port budgets).
set port_slack [dict create]
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set net [get_nets -quiet [get_full_name $port]]
  if {$net eq "" || [llength [get_pins -quiet -of_objects $net]] == 0} {
    continue
  }
  set bus [regsub -all {\[[0-9]+\]} [get_full_name $port] ""]
  set slack [get_property $port slack_max]
  if {![string is double -strict $slack] || abs($slack) > 1e6} {
    continue
  }
  if {![dict exists $port_slack $bus] || $slack < [dict get $port_slack $bus]} {
    dict set port_slack $bus $slack
  }
}
set file [open $report_dir/ports.rpt w]
foreach bus [lsort [dict keys $port_slack]] {
  puts $file [format "%-32s %8.0f" $bus [dict get $port_slack $bus]]
}
close $file

# Logic levels: cells between the launch point and the capture point
proc path_levels {path_end} {
  set levels 0
  foreach pin [[$path_end path] pins] {
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  return $levels
}

proc path_point {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  return [get_full_name [$pin instance]]
}

# The first instance (u_*) on the way down to a path point, "top" for a
# cell of the top module itself, or "port"
proc path_unit {pin} {
  if {[$pin is_top_level_port]} {
    return port
  }
  set name [string map {\\ ""} [get_full_name [$pin instance]]]
  foreach part [lrange [split $name "./"] 0 end-1] {
    if {[string match u_* $part]} {
      return $part
    }
  }
  return top
}

proc path_line {path_end} {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  return [format "%8.0f %6d  %-20s %-20s %s -> %s" [get_property $path_end slack] \
    [path_levels $path_end] [path_unit $start] [path_unit $end] [path_point $start] \
    [path_point $end]]
}

# A path that starts in one instance below the top and ends in another
# crosses units in the slice
proc crosses_units {path_end} {
  set from [path_unit [get_property $path_end startpoint]]
  set to [path_unit [get_property $path_end endpoint]]
  return [expr {$from ne $to && "port" ni [list $from $to] && "top" ni [list $from $to]}]
}

set path_header [format "%8s %6s  %-20s %-20s %s" slack levels from_unit to_unit "start -> end"]

# Worst endpoints
#
# The 20 worst endpoints of the whole design, and the worst 50 of those whose
# worst path crosses units. The second list looks at the 20,000 worst
# endpoints only, so it can miss a crossing path hidden behind a worse path
# to the same endpoint.
set worst_ends [find_timing_paths -path_delay max -group_path_count 20000 \
  -endpoint_path_count 1 -sort_by_slack]
set file [open $report_dir/worst_paths.rpt w]
puts $file $path_header
foreach path_end [lrange $worst_ends 0 19] {
  puts $file [path_line $path_end]
}
close $file

set file [open $report_dir/cross_unit_paths.rpt w]
puts $file $path_header
set listed 0
foreach path_end $worst_ends {
  if {$listed < 50 && [crosses_units $path_end]} {
    puts $file [path_line $path_end]
    incr listed
  }
}
close $file

# Failing endpoints, worst path each, and again those that cross units
set failing [find_timing_paths -path_delay max -slack_max 0 -group_path_count 100000 \
  -endpoint_path_count 1 -sort_by_slack]
set failing_count 0
set cross_unit {}
set file [open $report_dir/failing_paths.rpt w]
puts $file $path_header
foreach path_end $failing {
  if {[get_property $path_end slack] >= 0} {
    continue
  }
  incr failing_count
  set line [path_line $path_end]
  puts $file $line
  if {[crosses_units $path_end]} {
    lappend cross_unit $line
  }
}
close $file
set file [open $report_dir/failing_cross_unit.rpt w]
puts $file $path_header
foreach line $cross_unit {
  puts $file $line
}
close $file

# Summary
set cells [get_cells *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property [get_property $cell liberty_cell] area]}]
}

set summary [open $report_dir/summary.txt w]
puts $summary "top $::env(DESIGN_NAME)"
puts $summary "config $::env(DHN_CFG)"
puts $summary "cells [llength $cells]"
puts $summary "registers [llength $flops]"
puts $summary "macros [llength $macros]"
puts $summary [format "area_um2 %.0f" $area]

# Nets that placement will buffer. Their load is all pin capacitance here, so
# a path through one looks slower than it will be after placement.
set high_fanout 0
foreach net [get_nets *] {
  if {[get_full_name $net] in {clk_i rst_ni}} {
    continue
  }
  if {[llength [get_pins -quiet -of_objects $net -filter "direction == input"]] > 32} {
    incr high_fanout
  }
}
puts $summary "nets_over_32_loads $high_fanout"
puts $summary "failing_endpoints $failing_count"
puts $summary "failing_cross_unit [llength $cross_unit]"

foreach group $groups {
  set paths [find_timing_paths -path_delay max -path_group $group -group_path_count 1]
  if {[llength $paths] == 0} {
    puts $summary "${group}_slack_ps none"
    continue
  }
  set path_end [lindex $paths 0]
  puts $summary [format "%s_slack_ps %.0f" $group [get_property $path_end slack]]
  puts $summary [format "%s_path %s -> %s, %d levels" $group \
    [path_point [get_property $path_end startpoint]] \
    [path_point [get_property $path_end endpoint]] [path_levels $path_end]]
}

set worst [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
if {[llength $worst] == 0} {
  puts $summary "setup_slack_ps none"
} else {
  set worst [lindex $worst 0]
  puts $summary [format "setup_slack_ps %.0f" [get_property $worst slack]]
  puts $summary "start [path_point [get_property $worst startpoint]]"
  puts $summary "end [path_point [get_property $worst endpoint]]"
  puts $summary "levels [path_levels $worst]"
}
close $summary
