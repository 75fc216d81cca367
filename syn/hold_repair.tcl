# Hold repair after clock tree synthesis, with a larger buffer allowance
#
# Every output must hold 40 ps past its clock and every input is counted from
# 20 ps, so a unit with a few thousand cells and several hundred ports needs
# more hold buffers than the repair's default limit of 20% of its instances.
# The flow calls repair_timing_helper after this hook, so we wrap it here.
rename repair_timing_helper dhn_stock_repair_timing_helper
proc repair_timing_helper {args} {
  dhn_stock_repair_timing_helper {*}$args -max_buffer_percent 50
}
