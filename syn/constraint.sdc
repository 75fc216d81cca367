# Duncannon-HN timing constraints, one clock at 575 MHz (ASAP7 units are ps)

set clk_period 1739
set clk_port [get_ports clk_i]
create_clock -name clk_i -period $clk_period $clk_port

# Port budgets
#
# A unit's neighbours are given 20% of the period on their side of every
# port. The minimum input delay is a flop's clock-to-output time at the fast
# corner (about 40 ps), and outputs take no credit for the receiver's hold.
#
# The delays count from the clock pin of one of our own flops, not from the
# clock port. The flop across the port hangs off the same clock tree, so once
# the tree is built it launches and captures about one insertion delay
# (140 to 160 ps at the fast corner) after the clock port. Counted from the
# port, every input would need that much hold padding, several thousand
# buffers in the memory master. Before clock tree synthesis the clock is
# ideal and the reference changes nothing.
set io_max_delay [expr {0.2 * $clk_period}]
set input_min_delay 40
set output_min_delay 0

set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set reference_args {}
if {$reference ne ""} {
  set reference_args [list -reference_pin $reference]
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max_delay -clock clk_i {*}$reference_args $data_inputs
set_input_delay -min $input_min_delay -clock clk_i {*}$reference_args $data_inputs
set_output_delay -max $io_max_delay -clock clk_i {*}$reference_args [all_outputs]
set_output_delay -min $output_min_delay -clock clk_i {*}$reference_args [all_outputs]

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
# The way power switches acknowledge asynchronously, and dhn_sync's first
# flop samples them.
set power_good [get_ports -quiet way_power_good_i*]
if {[llength $power_good] > 0} {
  set_false_path -from $power_good
}
