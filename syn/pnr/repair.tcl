# Timing repair without the default buffer cap

# Every input bit of a unit reaches its flops with a minimum delay of 0 and
# needs a hold buffer once the clock tree is built. Wide ports then pass the
# default cap of 20% of the unit's cells, so the cap is raised to its size.
if {[info commands orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
