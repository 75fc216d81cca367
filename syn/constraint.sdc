# Duncannon-HN timing constraints, one clock at 575 MHz (ASAP7 units are ps)

set clk_period 1739
set clk_port [get_ports clk_i]
create_clock -name clk_i -period $clk_period $clk_port

# Port budgets
#
# Every connection between two units shares one period between the sender,
# the wire and the receiver, and the three shares add up to at most 1. By
# default an output is registered. Its sender keeps 15% (261 ps), enough for
# a flop's clock-to-output at the slow corner and a gate or two of fan-out
# buffering. The wire between two placed units gets 10% (174 ps). The
# receiver therefore sees its inputs arrive at 25% of the period, and an
# output must leave by 15%, which puts the output delay at 85%.
#
# A connection that is combinational on both sides is listed in
# port_splits.tcl with a sender and a receiver share, and both units'
# constraints take their side of it from there. The slice's own ports keep
# the default.
set sender_share 0.15
set wire_share 0.10
set input_max_delay [expr {($sender_share + $wire_share) * $clk_period}]
set output_max_delay [expr {(1.0 - $sender_share) * $clk_period}]

# Hold budgets
#
# A receiver may count on its inputs holding for 20 ps after its own clock
# edge. The slice's clock tree may put a receiving flop's clock up to
# skew_allowance later than the sending flop's, so every output must hold for
# the receiver's 20 ps plus that allowance after the sender's clock edge.
# Units laid out one by one therefore compose at the slice as long as its
# clock tree keeps the skew between two connected units within 20 ps.
set input_min_delay 20
set skew_allowance 20
set output_min_delay [expr {-($input_min_delay + $skew_allowance)}]

# The delays count from the clock pin of one of our own flops, not from the
# clock port. The flop across the port hangs off the same clock tree, so once
# the tree is built it launches and captures about one insertion delay
# (140 to 160 ps at the fast corner) after the clock port. Counted from the
# port, every input would need that much hold padding, several thousand
# buffers in the memory master. Before clock tree synthesis the clock is
# ideal and the reference changes nothing.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set reference_args {}
if {$reference ne ""} {
  set reference_args [list -reference_pin $reference]
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max_delay -clock clk_i {*}$reference_args $data_inputs
set_input_delay -min $input_min_delay -clock clk_i {*}$reference_args $data_inputs
set_output_delay -max $output_max_delay -clock clk_i {*}$reference_args [all_outputs]
set_output_delay -min $output_min_delay -clock clk_i {*}$reference_args [all_outputs]

# Explicit splits
#
# The flow copies this file before it reads it, so the table is found
# through DHN_PORT_SPLITS, which syn/config.mk sets.
source $::env(DHN_PORT_SPLITS)

# A port in several rows takes the smallest share of its own side, so that
# an output leaves in time for every receiver and an input is timed from its
# latest sender
set design $::env(DESIGN_NAME)
set output_shares [dict create]
set input_shares [dict create]
foreach split $port_splits {
  lassign $split sender output receiver input sender_split receiver_split
  if {$sender_split + $wire_share + $receiver_split > 1.0001} {
    error "split of $sender $output to $receiver $input leaves the wire less than its share"
  }
  if {$sender eq $design} {
    if {![dict exists $output_shares $output]
        || $sender_split < [dict get $output_shares $output]} {
      dict set output_shares $output $sender_split
    }
  }
  if {$receiver eq $design} {
    if {![dict exists $input_shares $input]
        || $receiver_split < [dict get $input_shares $input]} {
      dict set input_shares $input $receiver_split
    }
  }
}

proc split_ports {pattern} {
  return [get_ports -quiet $pattern]
}

dict for {output share} $output_shares {
  set ports [split_ports $output]
  if {[llength $ports] == 0} {
    error "no output $output on $design"
  }
  set_output_delay -max [expr {(1.0 - $share) * $clk_period}] -clock clk_i \
    {*}$reference_args $ports
}
dict for {input share} $input_shares {
  set ports [split_ports $input]
  if {[llength $ports] == 0} {
    error "no input $input on $design"
  }
  set_input_delay -max [expr {(1.0 - $share) * $clk_period}] -clock clk_i \
    {*}$reference_args $ports
}

# Drive and load, the load being about four gate inputs in fF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.3 [all_outputs]

# Reset
#
# rst_ni keeps the port delays above, because inside the slice it comes from
# the reset synchronizer's flop. Its recovery and removal checks only mean
# something once the flow has buffered the reset tree, so timing before
# placement covers data pins only.

# Exceptions
#
# test_en_i opens the clock gates and passes rst_ni around the reset
# synchronizer for scan. It is tied low in operation, so functional timing
# holds it there.
set test_enable [get_ports -quiet test_en_i]
if {[llength $test_enable] > 0} {
  set_case_analysis 0 $test_enable
}

# The way power switches acknowledge asynchronously, and dhn_sync's first
# flop samples them.
set power_good [get_ports -quiet way_power_good_i*]
if {[llength $power_good] > 0} {
  set_false_path -from $power_good
}

# bi_clk_o is the back-invalidation tracker's gated clock, not data. Its
# delay from clk_i is insertion delay, which the slice's clock tree balances.
set gated_clock [get_ports -quiet bi_clk_o]
if {[llength $gated_clock] > 0} {
  set_false_path -to $gated_clock
}
